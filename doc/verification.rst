.. ============================================================================
.. verification.rst : test plan and verification environment
.. ============================================================================

==============================
Grommet-RSW Verification Plan
==============================

.. sectnum::

Environment
===========

The top-level testbench (``grm_tb_top``) drives ``grm_top`` through one codec
bus-functional model per port 1 to 9 and one APB4 model. A codec model paces
words at line rate in 32-bit line slots, interleaves VCs word by word, returns
transmit credits with a configurable buffer depth and random withholding, and
can drop ``link_up``. The C transaction-level reference model is called over
DPI-C. It mirrors every register write of the test, predicts each packet per
output <port,VC> from the configuration and the bytes the codec actually sent,
and the scoreboard compares every delivered packet with it. The scoreboard
also checks the three packet invariants of the interface specification
(order and wholeness per input VC and output VC, no interleaving on an output
VC, every accepted byte once per branch or spilled with EEP).

The model and the top-level tests are written from the interface
specification alone. Unit testbenches exist for the hardest units and for the
units whose behaviour is not fully visible at the pins. Each compares the unit
with an independent model in the testbench. Every unit carries concurrent
assertions in its bound checker module (``rtl/chk``), which are on in every
simulation.

Every test runs on a fixed seed, has a cycle watchdog and ends with
``TEST PASSED`` only when every check held. ``make test`` runs them all and
counts the tests listed as known failures in the known-issues list apart.

Unit Tests
==========

The unit testbenches are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Coverage
   * - ``unit_rxp``
     - Random packets with framing errors, credit errors, empty packets and
       port-down events, every buffer write compared cycle by cycle
   * - ``unit_secded``
     - Every single-bit flip corrected, double flips detected
   * - ``unit_ibuf``
     - Reads against a buffer model, credit and space accounting, one VC at
       one word per cycle, the alternating stalled and flowing pattern on a
       near-full buffer (DR-1), seven VCs filling pool and quotas with the
       eighth paused and credits unused (SR-1), lookup requests and
       re-requests, spill, ECC errors through the RAM backdoor, integrity
       flushes
   * - ``unit_hdr``
     - Lookups of every address class and error against a table model with
       random contents and bad parity
   * - ``unit_xsch``
     - Random connections with random multicast residues under contention
       and credit withholding down to one credit per output VC, each word
       once per branch and in order, no word without credit, one word per
       output slot, second words of deleted tails granted on their own
       (DR-4, DR-5), failed lookups of packets queued behind open packets
       spilled only after the open packet has left
   * - ``unit_txp``
     - Deleted and whole packets of every end-marker position and length,
       VCs interleaved, second words granted later with their own credit,
       ECC-fatal words, closes and port-down pulses, the sent byte stream
       checked per VC
   * - ``unit_cfg``
     - Every register against a register model, VN_MAP and ROUTE rejection,
       strobe rejection, commit of written entries only with a forced upset
       of an unwritten shadow entry (SR-4), reset during APB traffic
   * - ``unit_stat``
     - Random event streams, one-word-packet storms on every port through
       every VC (DR-12), counter reads at random times, interrupt set, mask
       and clear, reset in mid-traffic

Top-Level Tests
===============

The top-level tests are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Coverage
   * - ``path_unicast``
     - One VN, every link port to every link port by path address
   * - ``logical_unicast``
     - Routes over APB, deletion on and off, every end-marker position, the
       address-only packet (DR-3)
   * - ``several_vns``
     - Eight VNs interleaving on every port
   * - ``back_to_back``
     - Back-to-back packets on one VC to two outputs, one starved of credit
       (DR-2)
   * - ``one_credit``
     - Codec with one credit per VC, deleted packets of one, two and three
       words (DR-4)
   * - ``random_traffic``
     - Random unicast on all VNs with random backpressure
   * - ``reset_mid_traffic``
     - ``rst_n`` alone in mid-traffic, then an APB access and a packet in the
       first cycle after reset (DR-7)
   * - ``link_down``
     - ``link_up`` dropped in mid-packet on the input and on the output side,
       then traffic (DR-7)
   * - ``latency``
     - Unloaded latency with and without deletion
   * - ``rate_one_vc``
     - Sustained rate of back-to-back short packets on one VC (DR-11)
   * - ``multicast_group``
     - Overlapping multicasts with mixed deletion and group-adaptive sets
       under random backpressure
   * - ``framing_errors``
     - Every framing error and a credit error, each followed by a good packet
       on the same VC (SR-3)
   * - ``regs_reset``
     - Reset value and access type of every register
   * - ``regs_vnmap``
     - VN_MAP acceptance and rejection with the inverse read back
   * - ``regs_route``
     - ROUTE and PORT_CTRL rejection, partial strobes, ERROR_ADDR
   * - ``regs_commit``
     - Commit count and the uncommitted-change status
   * - ``regs_reset_apb``
     - Reset in the middle of APB traffic and an access in the first cycle
       after reset

Planned Tests
=============

The tests below wait for units that are not built yet. Each is named after
the case it covers.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``source_stall``
     - Source stall on unicast and on a multicast with one branch starved of
       credit and a long or disabled sink timeout, release within the
       timeout plus 16 cycles (DR-10)
   * - ``sink_stall``
     - Sink stall on one multicast branch while the others complete, and a
       deleted tail past byte 0 stalled with one credit left (SR-2)
   * - ``owed_eep``
     - Sink timeout followed at once by a new packet on the same output VC,
       credits returned one at a time (DR-6)
   * - ``port_disable``
     - PORT_CTRL disable and enable in mid-packet, and a forced integrity
       flush, each followed by traffic and an APB access (DR-7)
   * - ``mcast_reservation``
     - Two multicasts with overlapping sets arriving together, a route
       change committed while a multicast holds a reservation followed by
       unicast to the old branches (DR-8), and the two-pair starvation case
       (SR-5)
   * - ``group_adaptive_tie``
     - Two group-adaptive ports freeing in the same cycle
   * - ``vn_remap_open``
     - A VN remap committed while a wormhole on that VC is open
   * - ``mcast_eep``
     - An EEP arriving mid-packet on a multicast
   * - ``broadcast``
     - Forwarding on every mask, a message delivered on two ports in quick
       succession (DR-9), a late echo behind the last sequence (SR-6),
       babbling detection and clear, full output buffer, port 0, time
   * - ``counters``
     - Every counter against the model, one-word packets on every port
       through every VC (DR-12), each interrupt source
   * - ``inband``
     - In-band configuration of every table with a multi-hop reply path, a
       read reply, an EEP-ended and an oversized command packet, APB and
       in-band writes to one entry in one cycle
   * - ``scrub``
     - A flipped live-table bit restored from a clean shadow entry, and one
       invalidated
   * - ``throughput``, ``isolation``
     - The throughput and isolation targets
