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

The packet model also counts the packets received and sent on every
<port,VC>, the packets spilled and the routing errors, as the statistics
counters must. A packet with a branch made optional by a link loss or a
disable may or may not have been spilled and counted as a routing error, so
those two counters are checked against a range after such events. A packet
counts once as spilled however many of its branches lose words, because the
model marks every branch of the packet at its first loss. The part of a
branch that a codec model held when its link fell is reported to the model,
which counts its packet as spilled, only in tests that ask for it, because
the model cannot tell in general which packets a link loss cut before any
of their words arrived.

A codec model takes a word from the transmit pins only while ``link_up`` and
``port_ready`` are both high. A word in a cycle with ``port_ready`` low is an
error, because the switch drives both pins in the same cycle. The switch
samples ``link_up`` at the clock edge, so a word on the pins in the first
cycle in which ``link_up`` is low is void at the codec, and a word in any
later cycle with ``link_up`` low is an error. The void word must still have a
credit. A void end word is reported to the model, which leaves it out of the
sent counters and does not count its packet as spilled for it.

The model routes a packet when its first word is accepted. Two cases need
help from the test, because the model does not see when a connection is
made. When a commit makes the lookup of a waiting packet stale, the test
names the input VC and the model routes its oldest undelivered packet again
with the live tables, in its place in the order. Around a link loss in random
traffic the switch may or may not deliver the branches to that port, so
those branches, and packets routed to the port while the link changes, are
optional: they are checked when they arrive and not missed when they do
not.

A branch closed before any of its words has left delivers an EEP alone,
which does not tell which packet it ends. The model holds each such EEP as a
claim on its output VC, and every packet routed before the claim and waiting
on that output VC is a candidate. A claim is given to a packet once the
deliveries after it leave one choice, either because a later packet of the
same input arrives or because as many candidates are left as claims. A
packet that arrives after a claim rules out the later packets of its input
for that claim, because they would have been closed ahead of it. A claim
left without a candidate is an error. A claim still open at the end
of a test is given to one of its candidates, none of which arrived: one
that had to arrive if there is one, and otherwise the oldest, whose branch
a fall made optional.

A delivered word can equal the expected word of several packets that may
each arrive next on its output VC, for example the word holding only EOP of
two address-only packets on deleting branches. The model then holds the word
as a token with those packets as candidates, and later deliveries rule
candidates out. When a number of tokens of one output VC have their
candidates among as many packets, each of those packets is taken. At the end
of a test the tokens are matched to their candidates, and the count of owed
packets leaves out the packets that tokens can account for. The replies of
the in-band engine are ordered only against replies to commands from the
same input VC, because the order of packets from two input VCs on one output
VC is free. The test ``equal_words`` places the address-only packet of one
input behind the address-only packet and a longer packet of another input on
one output VC.

Each link port also has a broadcast model, which offers messages at set
cycles and takes messages with random ``ready`` withholding or a full stall.
Separate C models predict the broadcast forwarding rule with its repeat, rate
and quiet state, the statistics counters, and the execution of in-band
command packets with their replies. A predicted reply is handed to the packet
model as a packet entering port 0, so the scoreboard checks it like any other
delivery.

The model and the top-level tests are written from the interface
specification alone. Unit testbenches exist for the hardest units and for the
units whose behaviour is not fully visible at the pins. Each compares the unit
with an independent model in the testbench. Every unit carries concurrent
assertions in its bound checker module (``rtl/chk``), which are on in every
simulation.

A scrubbing test upsets a live-table bit by forcing the whole live array
that holds it (for example ``dut.u_cfg.u_tables.live_route``, or
``live_vn``, ``live_vn_inv``, ``live_timeout``, ``live_port_ctrl`` and
``live_bcast``) to its current value with that bit inverted for one cycle and
then releasing it. The flops keep the upset value until the scrubber repairs
the entry, because Verilator cannot force one element of an array.

Every test runs on a fixed seed, has a cycle watchdog and ends with
``TEST PASSED`` only when every check held. ``make test`` runs them all and
counts the tests listed as known failures in the known-issues list apart.
A line ``NAME:N`` of ``dv/tests/top_tests.txt`` runs test NAME on seed N. The
random top-level tests (``random_traffic``, ``multicast_group``,
``mixed_traffic``, ``mixed_all_vns`` and ``fault_mix``) run on seeds 1, 2 and
3, and every other test runs on the seed given to ``make test`` (``SEED``, 1
unless set). The unit tests also run on that seed.

Every simulation the project runs, of a test, a mutant, a figure or the
gate-level netlist, starts with every flop, RAM word and other four-state
variable that has no initializer set at random (``+verilator+rand+reset+2``).
The values are drawn from the run's own seed (``+verilator+seed+N``), so a
failing run can be repeated. Verilator takes seed 0 as a request for a fresh seed, so seeds
start at 1. Each testbench starts ``rst_n`` high and drops it at or before
the first clock edge, because an asynchronous reset acts only on a falling
edge in simulation.

The runner accepts a listed known failure only when the test fails with the
error that its row gives and with no other, as set out in the known issues,
section Failing Tests.

Two run-time switches of the testbench help in the search for a failure.
``+send_trace`` prints every packet a codec model sends, with its input
<port,VC>, cycles, size, address and tag, and ``+rx_trace`` every packet a
codec model receives. ``+no_perf_mon`` stops the sampling of the performance
monitor in runs that take no figure, and a performance test run with it
stops with an error.

Unit Tests
==========

The unit testbenches are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Coverage
   * - ``unit_rxp``
     - Random packets with framing errors, credit errors, empty packets,
       falls of ``link_up``, enable and flush lasting one cycle or more,
       words sent while the port is down and reset in mid-traffic, every
       buffer write, event and credit compared cycle by cycle
   * - ``unit_secded``
     - Every single-bit flip corrected, double flips detected
   * - ``unit_ibuf``
     - Reads against a buffer model, credit and space accounting, one VC at
       one word per cycle, the alternating stalled and flowing pattern on a
       near-full buffer (DR-1), seven VCs filling pool and quotas with the
       eighth paused and credits unused (SR-1), empty and waiting VCs
       credited to their quota beside a flowing VC and the first pool
       credit in the cycle after the connection (PR-2), a buffer filled
       with every credit landed, or with credits left unused, that must
       drain once the sinks open (PR-4), lookup requests and
       re-requests, spill with its rate, ECC errors through the RAM
       backdoor, integrity flushes, and one spill count per packet that
       loses words to a spill, a lost branch, an uncorrectable read or a
       discarded second word, each packet marked by the testbench. Second
       words are reported for packets one to three tails back, for the
       oldest packet still kept and for packets already forgotten. A lost
       branch names the packet that was open in the cycle before it
       arrives, and some are sent in the cycle the packet's tail leaves,
       with that tail also reported dropped at the output, so the packet
       must count once.
   * - ``unit_tmo``
     - Random run conditions on all 160 timers against a behavioural timer
       model, with limit changes while running, every timer of a port
       expiring in one cycle, a limit of one, a run one cycle short, a
       disabled timer held past 2^20 cycles, closes of an owed second word
       that start the owner's timer again, and reset in mid-run. Every
       expiry must leave within eight cycles, once per run, and nothing
       else may leave.
   * - ``unit_hdr``
     - Lookups of every address class and error against a table model with
       random contents and bad parity
   * - ``unit_conn``
     - Connections against a behavioural allocator model with a matcher,
       timer and input-buffer stand-in: fields and branches of every
       connection, one owner per output VC, order per input VC, random
       unicast, multicast and group-adaptive traffic with stale and failed
       lookups, sink-stall closes and source-stall aborts, the next packet
       prepared before every tail of a back-to-back stream (DR-11), two
       group-adaptive ports freeing in the same cycle used in turn, two
       overlapping multicasts arriving together, five overlapping multicast
       streams of one VN checked against the wait bound (SR-5), a commit
       while a multicast holds a reservation followed by unicast to the old
       branches (DR-8), ports going down under open, prepared and waiting
       packets, the lost-branch events of the spill count, the
       routing-error count of failed lookups and of lookups to a down port,
       and a source abort in the cycle of a packet's done, unicast and
       multicast, while the VC's next packet holds the same output VCs,
       prepared before the tail or passed to it at a lookup result of that
       cycle. No branch may be cut or spilled, and a packet of another port
       that waits for one of those output VCs must not take it. Closes of an
       owed second word while the output VC's new owner holds it by its
       current or by its next connection, directed and at random, must leave
       the owner in place. A close of an owner's word in the cycle after the
       matcher saw that use end (an abort while the VC's next packet shares
       the output VCs, a multicast tail released on one branch, a port down
       for one cycle), directed and at random, must be void. A close of an
       output VC that the VC's granted next packet holds, landing while that
       packet waits or in the cycle of its promotion, alone or with an abort
       or a port loss, unicast and multicast, must cut that branch from the
       next packet, report the loss once and spill a packet left with no
       branch once it is current. When the current packet holds the same
       output VC the close is its own and the next packet keeps it. The
       owner registers are compared with the model in every cycle.
   * - ``unit_xsch``
     - The matcher alone, on seeds 1 to 5, against behavioural models of the
       buffer windows, the allocator, the codec credits and the stall
       timers: every grant the next word of its input VC for that branch and
       the word of the read launched two cycles before, one VC per input per
       slot, every commit after the word reached its branches, done only
       after the tail reached every branch, no interleave per output VC, no
       credit overdrawn, no read from a bank vetoed for two cycles (MR-1 to
       MR-5, DR-4 to DR-6), the unloaded latency of three cycles from a
       connection to its grant, one VC at one word per cycle, eight inputs to
       eight outputs using every slot, multicast with partial delivery under
       credit starvation, deleted packets of every tail position, short
       packets passing straight, owed EEPs with credits withheld, and closes,
       aborts, port losses and bank vetoes with the pipeline busy. The source
       timer's run is checked against the buffered words, and a multicast
       with one branch a credit short must keep it running across the late
       branch's grant. A sink close landing in the cycle after an abort of
       its branch must owe nothing and one in the same cycle one EEP. A close
       of an owed second word one cycle before, with or after an abort of
       the output VC's new owner must owe two EEPs and never send the word,
       and an output VC that owes six EEPs so, after four owners aborted in
       turn, must take no new owner until they are paid down to four and
       must then send all six. A close of an owed second word in the
       cycle after its payment, or after its port went down for one cycle,
       must owe and drop nothing, an abort in the cycle after one branch of
       a multicast committed its tail must owe an EEP only on the branches
       still waiting, and the sink run must be low in the cycle after every
       end of an owner's use
   * - ``unit_txp``
     - Deleted and whole packets of every end-marker position and length,
       VCs interleaved, second words granted later with their own credit,
       ECC-fatal words, closes and port-down pulses, the sent byte stream
       checked per VC. Each second word discarded by a close or by the port
       going down must be reported on its own output VC with the packet
       number taken with its tail and the packet's age at the input, which
       the testbench follows without wrapping while the open numbers
       advance at random rates and inputs are flushed. A held word past the
       live age whose packet the input reports as counted by another output
       must stay quiet. Port-down pulses come from ``link_up`` or from a
       disable. Directed disables hit the first, a middle and the end word
       of three-word packets, one-word packets and the second word of a
       deleted tail, whole and deleted, four times each. ``tx_valid`` must
       stay low while ``port_ready`` is low, the words before the disable
       must reach the codec and every lost word must be reported once.
   * - ``unit_cfg``
     - Every register against a register model, VN_MAP and ROUTE rejection,
       strobe rejection, commit of written entries only with a forced upset
       of an unwritten shadow entry (SR-4), reset during APB traffic. In-band
       command packets on port 0 against a model of the engine: every reply
       path length, random commands with random credit and counter delays,
       refused packets of every kind, the largest packet, one or two packets
       on every VC at once with round-robin service, an APB write meeting
       in-band accesses to one entry, port 0 going down while a packet is
       received and while a reply is sent. Scrubber repairs of upset entries
       in every live table, restored and cleared, with ``SCRUB_INFO``,
       ``ERROR.SCRUB`` and the error interrupt. ``BABBLE`` and ``ERROR``
       clears that complete in the cycle of a setting event must leave the
       bit set
   * - ``unit_stat``
     - Random event streams, one-word-packet storms on every port through
       every VC (DR-12), counter reads at random times, interrupt set, mask
       and clear, reset in mid-traffic
   * - ``unit_fv``
     - The proof harnesses in simulation at three ports and two VCs (see
       section `Formal Proofs`_)
   * - ``unit_bcst``
     - Random messages on every port and from port 0 against a model of the
       forwarding rule, with echoes and old sequences, rate limits, sequence
       memory that runs out, port-down events, random backpressure and a
       stalled codec, babbling flags cleared at random, in the cycle of a
       new detection and in the arrival cycle of the cleared port's own
       message (a message taken one cycle before, in and after the clear's
       cycle, and a clear of two ports meeting a detection), every message copy delivered to two ports in quick
       succession with late echoes (DR-9, SR-6), time and port 0 delivery,
       channel entries, ``BC_QUIET`` and ``TIME_CHAN`` changed while
       messages are in flight, reset in mid-traffic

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
     - Back-to-back packets on one VC to two outputs, one starved of credit,
       and behind a multicast with a starved branch (DR-2)
   * - ``one_credit``
     - Codec with one credit per VC, deleted packets of one, two and three
       words (DR-4)
   * - ``random_traffic``
     - Random unicast between all nine codec ports on random VN maps with
       random backpressure, three seeds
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
       under random backpressure, three seeds
   * - ``mixed_traffic``
     - Random unicast, multicast and group-adaptive traffic between all nine
       codec ports on random VN maps, with random backpressure and link
       losses, three seeds
   * - ``mcast_overlap``
     - Two multicasts with overlapping sets arriving together, alone and
       against unicast streams, every branch within the wait bound W
   * - ``ga_tie``
     - Two group-adaptive ports freeing in the same cycle, then used in turn
   * - ``vn_remap_open``
     - Input and output VC remapped and committed while a wormhole on them
       is open
   * - ``mcast_route_commit``
     - Route change committed while a multicast holds a reservation, then
       unicast to the old branches (DR-8)
   * - ``mcast_eep``
     - EEP in a multicast as end marker at every position, from a framing
       error and from an input link loss
   * - ``spill_back_to_back``
     - Packets spilled at their lookup between delivered packets of one
       input VC
   * - ``address_only``
     - Address-only packets on deleting and keeping branches of every mode
   * - ``deleted_handover``
     - Deleted packets of every end-marker position on a busy port, the
       output VC handed at once to a whole packet and back (DR-3)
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
   * - ``bcst_forward``
     - Forwarding with every port left out of a mask in turn, all ports and
       random masks, from every link port, drops for a disabled channel, a
       channel above 31, a source outside the mask and an old sequence, a
       late echo 127 and 128 behind (SR-6), ``BC_QUIET`` on and off, a port
       that is down, with random ``ready`` withholding
   * - ``bcst_babble``
     - One message on two ports two cycles apart and in the same cycle, the
       second copy a repeat that marks no port (DR-9), a babbling port, its
       interrupt, its drops and its clear, a repeat inside the rate window
       that leaves the rate state alone
   * - ``bcst_buffer``
     - One port stalled while five messages pass, the others served, the
       stalled port given the first two, no counter moved
   * - ``bcst_port0_time``
     - ``BC_TX`` inside and outside the mask, ``BC_RX`` and its interrupt,
       time messages from a link port and from port 0 with ``time_value``,
       ``time_strobe``, ``TIME_LO``, ``TIME_HI`` and the time interrupt,
       a repeat, distribution off and a moved time channel
   * - ``bcst_commit``
     - A ``BCAST`` commit and a ``BC_QUIET`` write completing while every
       link port offers back to back, with a message taken in the cycle of
       the access and in the cycle after it
   * - ``bcst_babble_clear_race``
     - A message accepted on a channel with a rate of 4, then a new message
       from another port 10 cycles later that babbles, with a ``BABBLE``
       write of 0x3FF completing in the cycle after its arrival and, in a
       second phase, two cycles after it. The bit must stay set in the
       first phase, where the set and the clear meet in one cycle, and clear
       in the second. The next message of the port, sent past the rate
       window, must be dropped in the first phase and forwarded in the
       second, and the broadcast drop counters are compared with the model.
       The arrival and the completing write are taken from the pins.
   * - ``bcst_babble_clear_arrival``
     - A port babbles on a channel with a rate of 1, and a ``BABBLE`` write
       clearing it completes one cycle after, in the same cycle as and one
       cycle before the port's next message arrives. The message must be
       dropped and counted in the first two phases and forwarded to every
       other port in the third. The spacing is taken from the pins, and the
       drop counters, ``BABBLE`` and the deliveries are compared with the
       model.
   * - ``stat_counters``
     - Every counter against the model after one-word packets on every port
       cycling through every VC (DR-12) and after mixed lengths, EEP ends and
       framing errors
   * - ``stat_reads``
     - A hot input VC read while it counts, each value within the packets
       ended before and after the access, never going back, four wait cycles
   * - ``stat_irq``
     - No status after reset or good traffic, the error source raised,
       masked, enabled and cleared with the ``irq`` pin. The ECC source is
       covered by ``unit_stat``, the route and spill sources by
       ``stat_errors`` and the others by the broadcast tests.
   * - ``stat_errors``
     - Invalid path addresses, an empty route and an unmapped input VC
       counted as routing errors and spills, the route and spill interrupts,
       all counters against the model with mixed traffic
   * - ``inband_tables``
     - Every table written and read in-band with a rejected ``ROUTE`` write,
       a commit and a reply path of three hops, traffic on the new tables, a
       read reply over a logical reply path, a packet of exactly 64 words
   * - ``inband_errors``
     - Command packets ended with EEP, of 65 words, with a reply path of 17
       bytes and with a partial command, each refused with ``ERROR.INBAND``
       and the in-band counter, each followed by a good packet
   * - ``inband_contention``
     - APB and in-band commits in the same cycles all counted, APB and
       in-band writes to one ``ROUTE`` entry, every APB write without wait
       states
   * - ``scrub_restore``
     - A bit upset in a clean live entry of every table restored. Each live
       table is compared with the model's live image before the upset and
       after the repair, and ``ERROR`` and every field of ``SCRUB_INFO``
       with the register image. The error interrupt, traffic after.
   * - ``scrub_invalidate``
     - A bit upset in live ``ROUTE`` and ``VN_MAP`` entries whose shadow
       entries hold uncommitted writes, the entry invalidated with
       ``SCRUB_INFO.cleared`` set and its packet spilled and counted, the
       written value after the commit
   * - ``source_stall``
     - Source stall on unicast with and without deletion, and on a
       multicast whose deleting branch runs out of credit one word short of
       the last word sent, which only the other branch has taken, with the
       sink timer off or four times longer (DR-10). Every branch ends with EEP,
       the rest is spilled and counted, the input VC goes on at once, a new
       owner of the closed output VC follows its owed EEP, and a source
       pausing for half the limit is never cut.
   * - ``sink_stall``
     - Sink stall on unicast and on one branch of a multicast while the
       other branches complete, a deleted tail past byte 0 with one credit
       on hand (SR-2), and a slow codec that is never cut
   * - ``owed_eep``
     - Sink timeout followed at once by a new packet from another input on
       the same output VC, credits then returned one at a time, with and
       without deletion on either packet (DR-6)
   * - ``sink_tail_race``
     - A unicast tail held for its last credit, which returns one cycle
       later in each of 25 rounds around a sink limit of 64 cycles, with the
       next packet of the input VC queued behind it. Every packet arrives
       whole or cut with one EEP, no EEP follows a whole packet, the next
       packet is never cut, and the rounds end both ways.
   * - ``sink_owed_second_next``
     - A deleted 9-byte tail leaves its first output word with the last
       credit of port 1 on VC 1 and owes the second. The next connection of
       <2,1>, whose packet to port 2 is held without credit, is granted the
       released output VC, and the sink limit of 20 cycles then expires for
       the owed word. A 300-byte packet of <1,1> follows, and credits return
       to both ports. The 9-byte packet must end with an EEP in place of its
       second word and count once as spilled, the other two must arrive
       whole one after the other in either order, and every counter is
       compared with the model. The pins must show that the second word was
       owed at the spill and that the 20-byte packet came in early enough
       to be granted before the expiry.
   * - ``sink_owed_second_current``
     - As ``sink_owed_second_next`` under a sink limit of 40 cycles, with
       <2,1> idle and its 20-byte packet coming in 2 to 7 cycles after the
       9-byte packet, one phase per offset, so that it owns the output VC
       from the tail's release. Credits return 8 cycles after the spill is
       seen, and the 20-byte packet must arrive whole in every phase.
   * - ``sink_close_after_abort``
     - A 26-word multicast of <2,w> to ports 4 and 8 pauses after word 21
       while port 8 holds 20 credits, so a source limit of 40 closes both
       branches one or two cycles before a sink limit of 42 or 43 expires on
       port 8's branch. Twelve phases over VCs 5, 1 and 6, with the packet of
       <5,w> waiting for <8,w> directly or as the next connection behind a
       packet to a port without credit. <8,w> must carry exactly one EEP and
       then the packet of <5,w> whole, with the transmit counters and the
       model's own counts at two packets and one EEP.
   * - ``second_close_abort``
     - A 9- to 15-byte packet of <1,w> to path address 8 leaves the first
       word of its tail with the last credit of <8,w> and owes the second.
       A 47-byte multicast of <2,w> to ports 4 and 8 follows and stops
       after its head, so a source limit of 40 aborts it near the sink
       expiry of the owed word. Sink limits of 46 to 56 on VCs 6, 1 and 3
       include the limit at which both land in one cycle, which the pins
       must place at least five limits inside the sweep. <8,w> must carry
       the first word, an EEP and an EEP alone, with its transmit counters
       and the spill counters equal to the model's.
   * - ``sink_close_promotion``
     - A 42-byte packet of <1,w> to port 1 holds <1,w> as the next
       connection behind a 512-byte packet to port 2, and a packet of <2,w>
       to port 1 queues behind it. <1,w> has no credit left, and a sink
       limit of 1, 2 or 3 cycles expires about when the connection becomes
       current. Phases over VCs 1, 3 and 6, with the long tail free or held
       for its last credits and credits back early or late, and with a
       multicast next packet on VC 2, follow a first phase on <5,5>. Each
       packet must end once on <1,w>, and the counters must match the model.
       The phases do not yet land the close in the promotion cycle itself,
       so the test also passes on the allocator before the cut of a closed
       next branch (see the known-issues list).
   * - ``close_order_sweep``
     - Thirty-six short phases, each with back-to-back packets on one input
       VC and packets of a second input on the same VC, unicast to one of
       two sinks or multicast to both, with and without deletion so that
       second words are owed. Source and sink limits are drawn from 1 to 4,
       8, 16 and 40 cycles, sink codecs hold credit back for random windows,
       sources stop in mid-packet, and every third phase drops a sink's
       link or disables it near a stream tail. Each phase must drain with
       every packet ended once on every branch, every VC holding its
       receive quota and the counters as in the model. Seeds 1, 2 and 3.
   * - ``release``
     - The release figure of source and sink stalls on unicast and
       multicast, against the bound of the timeout plus 16 cycles
   * - ``route_errors``
     - Invalid path addresses 10 to 31, an empty route entry, a live route
       entry with bad parity (forced), no output VC in the packet's VN on a
       single, path and multicast route and a skipped group-adaptive port,
       an unmapped input VC and a disabled destination. Routing-error and
       spill counters of every port and VC, the route and spill interrupts
       and ``irq``.
   * - ``link_state``
     - ``link_up`` dropped in mid-packet on the input and on the output
       side, then traffic and a table write in the first cycle the port is
       up, ``STATUS`` and the receive credits announced again (DR-7)
   * - ``port_disable``
     - ``PORT_CTRL`` disable and enable in mid-packet on the input and on
       the output side, with the same checks and the route to the port kept
       (DR-7)
   * - ``integrity_flush``
     - Every link RAM entry of one port given bad check bits under traffic
       in both directions. ``port_ready`` falls and rises, ``ERROR.INTEGRITY``
       and its interrupt are set, and the rebuilt buffer carries traffic
       (DR-7).
   * - ``reset_alone``
     - ``rst_n`` pulsed three times with ``link_up`` high in mid-traffic,
       ``port_ready`` low throughout, no receive credit before the port is
       ready, a table write in the first cycle after, then traffic (DR-7)
   * - ``mcast_reservation``
     - Five multicast streams of one VN started together in every round, on
       two disjoint port pairs, a set across the pairs, a set across their
       ends and a set over all four ports, with ``MCAST_WAIT`` at 64, 8 and
       0. Every branch is checked against the wait bound W, with H taken
       from the largest packet sent (SR-5).
   * - ``route_error_kinds``
     - Invalid path addresses, logical addresses never written, entries
       written with an empty port set in every mode, no output VC in the
       packet's VN on path, single, multicast and group-adaptive routes, an
       unmapped input VC, a disabled destination, and live single,
       multicast and group-adaptive entries with bad parity (forced). Each
       error is followed by a good packet on the same VC, and the
       routing-error and spill counters of every port and VC are read.
   * - ``ecc_uncorrectable``
     - Double-bit errors forced through the RAM backdoor into two waiting
       words of one unicast and into one word of the next, then a whole
       packet on the same VC. Each branch ends with EEP at the first bad
       word, and the uncorrectable ECC counters, the spill counters of every
       port and VC (one per packet) and the ECC and spill interrupts are
       checked against the model.
   * - ``source_held_words``
     - A multicast whose deleting branch holds one to four credits while
       the source stops after eight words. The source timer may close the
       branches only once every word sent has reached a branch, and then
       both are cut. Otherwise nothing is cut and both branches carry the
       packet whole once credit returns.
   * - ``mixed_all_vns``
     - Random unicast, multicast and group-adaptive traffic in eight phases
       whose VN maps together cover all 64 VNs, with random backpressure and
       link losses, three seeds
   * - ``fault_mix``
     - Four rounds of random unicast, multicast and group-adaptive traffic
       between all nine codec ports, with in-band command packets to port 0
       and their replies from it, under random backpressure. In every round
       one port loses its link in mid-packet and is disabled by
       ``PORT_CTRL`` in mid-packet, once in the random traffic and once
       under the staged stalls.
       The staged stalls are a unicast and a multicast branch cut by a sink
       timer and a multicast cut on both branches by a source timer, while
       background traffic runs, and exactly these four branches must be
       cut. After each part every counter is read and compared with the
       model. Three seeds.
   * - ``pipe_short_contention``
     - One VC of back-to-back whole and deleted packets of one, two and
       three words to a port that another input keeps busy, with a third
       input on the same output VC, with and without backpressure. Order
       and no interleave are checked by the model. Three seeds.
   * - ``pipe_deleted_straight``
     - Deleted packets of every end-marker position passing straight
       between each other and whole packets of the same input VC on one
       output VC, while another input keeps the port busy
   * - ``pipe_deleted_heads``
     - Path-addressed, deleting logical and deleting multicast packets from
       three inputs to a port that a fourth keeps busy. Three seeds.
   * - ``pipe_stall_rate``
     - A sink-stall close on a VN whose credits the codec withholds while
       six other VNs fill the port. No word and no EEP leaves on the closed
       VC before a credit returns, exactly one EEP leaves after it, and the
       other VNs carry at least 99 % of the words of the same run without
       the stall
   * - ``pipe_credit_stream``
     - Four hundred one-word deleted packets from two inputs on one output
       VC, a third of one input's packets address-only, through a codec that
       holds two and then one credit per VC. The stream must complete, and a
       packet after it too. Three seeds.
   * - ``pipe_inflight_cut``
     - A source pause swept from 8 cycles below to 16 above the source
       limit, a credit swept from 12 cycles before to 12 after the sink
       limit, and a link loss of the output port at 16 offsets from a
       packet's first word. Each round must end with one EEP per cut branch,
       and the packets behind it on the same output VC must arrive whole. A
       packet whose words never lie further apart than the source limit is
       never cut. The SPILL counters are compared before the link losses,
       whose cut packets the model cannot tell.
   * - ``pipe_last_credit``
     - Two inputs competing for one output VC through a codec that holds one
       credit per VC, with whole and deleted packets, with and without
       withheld credits. Three seeds.
   * - ``pipe_flush_waiting``
     - An integrity flush while a packet of the flushed port waits for an
       output VC held without credit, then packets of the same input VC to
       other ports, each checked by the model, before the output VC is
       freed
   * - ``pipe_repeated_close``
     - Two, five and seven packets sent one close apart to one output VC
       whose codec withholds every credit, so the sink timer closes their
       owners one after another. Each close is seen on the SPILL counters
       before any credit returns, and there must be as many closes as
       packets up to five, never more than seven, because an output VC that
       owes five EEPs takes no new owner. Once credits return exactly one
       EEP per closed packet must leave, and the other packets arrive whole.
   * - ``pipe_many_closes``
     - As ``pipe_repeated_close`` with twelve packets
   * - ``pipe_bare_eep``
     - One to three owners of one output VC closed by the sink timer before
       any of their words has left, from inputs above and below the input
       of a packet that waits behind them and arrives whole after the EEPs,
       two closed packets of one input, and a closed packet and a whole one
       of one input. Exactly one EEP per close must leave, and every SPILL
       counter is compared with the model.
   * - ``pipe_spill_second_word``
     - The second word of a deleted tail discarded by the sink timer while
       a later packet of the same input VC finishes whole, is spilled at
       its lookup, or both. Every SPILL counter is compared with the model.
   * - ``pipe_spill_interleaved``
     - Deleted packets of one input VC held at two or three clogged outputs,
       whose sink timers discard their second words. The outputs expire and
       are released in either order, with up to seven later packets of the
       VC, whole or spilled at their lookup, before, between and after the
       releases. Every SPILL counter is compared with the model. Three
       seeds.
   * - ``pipe_spill_branches_late``
     - A multicast deleted on two clogged outputs leaves a second word at
       each, and four to fourteen later packets of its input VC leave before
       the sink timers discard them in the same cycle, in consecutive cycles
       or far apart, or before one branch gets its credit. The packet must
       count once on the SPILL counters, as in the model.
   * - ``pipe_spill_port_down``
     - A deleted packet, unicast or multicast on two outputs, holds its
       second words at clogged outputs when the link of one output falls,
       with zero to eight later packets of its input VC. The other branch
       is delivered, closed by its sink timer or lost with a second link
       loss. The codec model reports the part of the branch it discards, and
       the packet must count once on the SPILL counters, as in the model.
   * - ``pipe_spill_forgotten``
     - A multicast deleted on two clogged outputs holds its second words
       while fourteen later packets of its input VC leave, so its input
       forgets it. The eighth of them, deleted to a third clogged output,
       has the same packet number modulo eight and holds its second word
       there too. The sink timers discard the held words in five orders,
       one and two in one cycle included, and each packet must count once
       on the SPILL counters, as in the model.
   * - ``pipe_spill_dropped_tail``
     - A unicast packet of 12 words streams to a port whose link falls at
       24 swept cycles after its first word reached the codec. Tails granted
       while the port was up are dropped at the transmit port, and end words
       on the pins as the link falls are void at the codec. The codec model
       reports the part it discards, and the SPILL counters must match the
       model, which counts no packet that lost only a void end word. At
       least one tail must be dropped at the transmit port.
   * - ``pipe_source_limit``
     - Source limits of 2 to 8 cycles, with the words of a packet spaced
       from one cycle up to the limit on the pins, and a limit of one cycle
       with packets sent back to back. No packet may be cut. Under limits of
       1, 2, 3, 4, 6 and 9 cycles, a pause after the head or after the third
       word of a packet to a free output is then swept cycle by cycle from 2
       cycles to the limit plus 16. A pause of the limit or less must not
       cut. A pause whose next word comes in the limit plus one cycles or
       more after the last word left must cut, with exactly the words before
       the pause ahead of the EEP and the EEP within the limit plus 16
       cycles of the last word. No pause may arrive whole once a shorter one
       is cut, and the shortest cutting pause less the limit must be the
       same for every limit.
   * - ``pipe_abort_inflight``
     - Source limits of 2 and 4 cycles on an input VC that sends one to six
       words to a port and stops, while the output VC is starved for 0, 3
       or 40 cycles, other VCs of the input send one-word packets, a second
       input loads the port and a third waits for the same output VC.
       Exactly one branch is cut, with exactly the words sent before the
       pause ahead of its EEP, the rest is spilled, the next packet arrives
       whole, and every counter is compared with the model.
   * - ``pipe_down_inflight``
     - An output port and then an input port lose their link 4 to 15 cycles
       after the first word of a packet, with grants in flight from three
       inputs and out of the port, unicast and multicast branches, deleted
       included. Each packet that the model ends with an EEP shows exactly
       one EEP delivery on every branch, paths through the port carry whole
       packets once the link returns, and every counter is compared with
       the model.
   * - ``pipe_source_run``
     - Source limits of 2, 3 and 4 cycles on an input VC sending at line
       rate, to a free output and to one whose codec withholds most credits
       so that words are read back from the link RAM. No packet may be cut.
       A single pause of the limit plus 40 cycles must cut the packet after
       exactly the words sent before it, with the EEP within the limit plus
       16 cycles of the last word, and so must a pause of 41 cycles after
       words sent back to back under a limit of one cycle. The codec of the
       output then holds back the credit of the head or of the third word,
       and the next word is sampled 1 to the limit plus 12 cycles after that
       credit, under the six limits of ``pipe_source_limit``. A next word
       sampled within the limit of the credit must not cut, and the edge is
       checked as in ``pipe_source_limit``.
   * - ``pipe_source_late_branch``
     - A multicast to two ports stops after four words under a source limit
       of 40 cycles. One branch takes all four, and the codec of the other
       holds back the credit of the fourth word and gives it, with one for
       the EEP, 0 to 40 cycles after the fourth word left on the first
       branch. Both branches must be cut, the first after exactly four
       words, and both EEPs must leave within the limit plus 16 cycles of
       that word. It fails on this release (see the known-issues list).
   * - ``pipe_stress``
     - Eight rounds of 160 random packets, each round with a new VN map
       (all 64 VNs over the rounds) and new random routes, under random
       credit withholding, draining, pacing and output VC starves, random
       source and sink limits and one link loss per round. Model and
       scoreboard check every delivery and every counter each round. Each
       round then stages a sink stall on one branch of a multicast and a
       source stall on another multicast, with every other limit cleared,
       which must cut exactly one and two branches. Seeds 1, 2, 3 and 11.
   * - ``pool_wait``
     - Six VCs of one input wait for output VCs that another input holds
       without credit while two VCs of the same input flow to a free
       output. Over 2,000 cycles the waiting VCs must hold no more than
       their quota of words and credits, a flowing VC must take pool
       credits and the input must be accepted at 99 % of line rate or more.
       Once the output VCs are free, a waiting VC must take pool credits
       and every packet must arrive whole.
   * - ``full_drain``
     - Every VC of one input owns an output VC whose codec gives no credit
       until every receive credit of the input has landed and only the
       reserve words are free, with no bank read held back. The sink then
       drains at 40 % and every packet must arrive. A second round fills
       the buffer through a sink that withholds 90 % of its credits, with a
       second input on the same output VCs.
   * - ``pipe_cut_pending_down``, ``pipe_cut_pending_disable``,
       ``pipe_cut_pending_close``
     - One VC streams a unicast packet of 700 to 1,200 bytes, whole or
       deleted, to a port that three other inputs load on other VNs while a
       fourth waits for the same output VC. The port's link falls, a
       ``PORT_CTRL`` disable is committed, or its codec stops and returns
       one credit near the sink limit, at one of 150 offsets swept cycle by
       cycle. Every delivery is checked by the model, a cut packet must end
       after exactly the words sent before the stop, and the counters are
       checked at the end.
   * - ``pipe_cut_alternate``
     - One VC sends short whole packets alternately to two ports, so that
       its grants in flight switch output between packets. A rival packet
       of another input owns an output VC of the first port, starves there
       and is closed by its sink timer at a swept phase of the stream. The
       close must leave the stream's grants to the second port unsent
       behind the killed ones, every stream packet must arrive whole and in
       order, and the rival's branch must be the only one cut.
   * - ``port_fall_sweep``
     - Two packets of one word, and then two of four words, sent back to
       back on one VC to a port that falls by its link and, in separate
       sweeps, by a ``PORT_CTRL`` disable, at every cycle from three cycles
       before the first word out to two after the last. Each fall must be
       seen before the first word, with each count of words received and,
       for the link, on an end word. After each fall the packets-sent, EEP,
       spill and routing-error counters are compared with the packets that
       arrived whole (a packet that lost only an end word void at the codec
       is not spilled) and with the model, and packets from the same input
       VC and from another input then arrive whole on the same output VC.
   * - ``abort_at_end``
     - A packet and the next packet of its input VC, which passes straight
       onto the same output VC, with an abort swept across the cycle of the
       first packet's end. The abort is the source timer of the input VC as
       the end word comes in after a pause, the sink timer of the first
       packet's other multicast branch as its last credit returns, or the
       link of that branch's port as the end word is sent there. The sweeps
       must reach both sides of the end, and the next packet must arrive
       whole and behind the first, checked by the scoreboard and the
       received log. Spill and all other counters are compared with the
       model.
   * - ``equal_words``
     - The address-only packet of one input follows the address-only packet
       and a longer packet of another input on one deleting output VC, so
       that two equal words meet on one output VC. The delivery order on
       that port is checked.
   * - ``isolation_replay``
     - The isolation measurement with no sink stalled in either phase, over
       20,000 cycles. Every VN must change by exactly 0.

Every top-level test checks the receive credits of every port at the pins.
No credit is pulsed from reset until the port is first ready, and at most
128 are outstanding on a VC. A fall of ``port_ready`` is accepted only in
reset, while the port is disabled in the model's live table or while the
test expects a flush, because the codec models and the packet model
otherwise follow the switch when a port goes down. The link-state, disable, flush and reset tests
also check that a port coming up announces at least the quota of 16 on every
VC.

The release figure is measured by ``make release`` at a limit of 300
cycles, from the transmit pins. For a source stall it is the cycle of the
owed EEP less the cycle of the last data word before it on the same output
VC. For a sink stall it is the cycle of the first word of the input VC's
next packet on another port less the cycle of the last data word on the
stalled branch, and it includes the discard of the one word left. The
limit is subtracted from both.

A branch closed by a timer is accepted by the model only where the live
source limit of its input port or the live sink limit of its output port is
set. It must carry a whole number of words of the branch's bytes and an EEP
word, and only the oldest undelivered packet of its input for that output VC
may be cut. The tests count the cut branches against the number their
stimulus must produce. In the flush test the packets of the flushed port that
were in flight may also be cut or lost, and packets to it may be spilled,
so the model forgets what is still owed once the flush is over.

Extra Seeds
-----------

The random tests ``random_traffic``, ``mixed_all_vns``, ``fault_mix`` and
``pipe_stress`` were run once more, outside ``make test``, on seeds from 4 to
23, each run made directly with the top-level binary that ``make test``
builds, with the performance monitor off (``+no_perf_mon``) and a limit of
20 minutes. The seeds of ``random_traffic`` and the first seeds of the
others were run on the RTL at commit e5f4a9d, and ``mixed_all_vns`` 12 and
14 to 22 on commit bb2e75e with the model of this release. A seed that
passes is not added to ``make test``, to keep its run time, and a seed that
fails is added with its entry in the known-issues list. The results are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Seeds passed
     - Seeds failed
     - Seeds not run
   * - ``random_traffic``
     - 4 to 23
     - none
     - none
   * - ``mixed_all_vns``
     - 4 to 22
     - 5, since passed
     - 23
   * - ``fault_mix``
     - 4 to 12
     - 9, since passed
     - 13 to 23
   * - ``pipe_stress``
     - 4 to 10, 12
     - 11, since passed
     - 13 to 23

``mixed_all_vns:5`` and ``fault_mix:9`` failed on faults of the model and
the testbench, which are fixed (section Environment), and both stay in
``make test``. ``pipe_stress:11`` passes since every round stages its own
stalls, and it stays in ``make test`` as well.

The four tests were then run on the new seeds 21 to 40, again outside CI,
with the coverage build of ``make test`` for the RTL and testbench at commit
5d698c0 as ``build/top/Vtb +test=NAME +seed=N +no_perf_mon``. A run took
about 4 s for ``random_traffic``, 16 s for ``mixed_all_vns``, 31 s for
``fault_mix`` and 75 s for ``pipe_stress``. The results are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Seeds passed
     - Seeds failed
     - Seeds not run
   * - ``random_traffic``
     - 21 to 40
     - none
     - none
   * - ``mixed_all_vns``
     - 21 to 40
     - none
     - none
   * - ``fault_mix``
     - 21 to 32, 34 to 40
     - 33
     - none
   * - ``pipe_stress``
     - 21 to 40
     - none
     - none

Of the 80 runs, 79 passed. ``fault_mix:33`` read one spilled packet more
on <6,6> than the model allows, at cycle 31,197 after port 4 is disabled.
A multicast word of <6,6> was dropped at port 4 as the port went down, and
the allocator's cut of that branch reached the input buffer in the cycle
after the packet's tail left, so the cut marked the next packet and one
packet counted twice. The input buffer now marks a cut at the packet that
was open in the cycle before, and the seed passes on the RTL of this
release. It is in ``make test``.

``fault_mix:23`` and ``fault_mix:26``, which failed on earlier RTL, read one
packet more on a packets-sent counter of port 9 than the model, for an end
word on the pins in the cycle ``port_ready`` fell. The transmit port of this
release drops such a word before the pins and reports it as spilled. Both
seeds are in ``make test``.

Coverage
========

Measurement
-----------

Every unit and top-level testbench is built once, with Verilator line
coverage and the cover properties of the bound checkers
(``--coverage-line --coverage-user``) beside the assertions. Each run of
``make test`` writes a data file of its own to ``coverage/data`` in the
build folder. ``make coverage`` runs ``make test`` first and then only
merges the data of every passing run with ``verilator_coverage`` and checks
it. A failing run stops in ``$fatal`` and writes no data, so a known failure
adds nothing to the figures.

Verilator gives every code point a type, and the line and branch figures
are taken apart by that type. The point types are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Type
     - Points
   * - line
     - Every straight-line block of a procedural block, every item of a
       ``case`` statement, and the path past an ``if`` whose other arm holds
       only ``$fatal`` or ``$error``
   * - branch
     - Both arms of every other ``if``, with or without an ``else``, and
       both arms of every conditional operator

A continuous assignment carries points only for its conditional operators.
A point counts as hit when any run hits it in any instance of its module.
The figures are taken over the shipped RTL (``rtl/*.sv``) only, not over
``rtl/chk`` or ``dv``. Code that cannot or need not be reached is listed in
``dv/coverage/exclusions.tsv`` with the file, the line or line range, the
arm (``else``, ``case`` or ``*`` for every point), the text of the first and
the last line of the range and the reason. A row of one line gives ``-`` as
its last text. The texts are compared with the source lines, leading and
trailing blanks removed, and a row that no longer matches fails the check
rather than cover other code. ``scripts/coverage.py`` applies that table.
The annotated sources are written to the build folder for the search of
unhit code.

``make coverage`` fails in the cases listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Fails when
   * - Figures
     - line or branch coverage of the shipped RTL is under 90 %, or either
       has no point
   * - Runs
     - a run of the test list or a unit testbench is missing from the tally,
       a test fails that is not a listed known failure, or a passing run
       left no data file
   * - Data
     - a line of a data file or of the tally has an unknown form, or a point
       in the shipped RTL has a type other than line and branch
   * - Exclusions
     - a row has no reason, matches no point or hides a point that was hit,
       or the source at its first or last line differs from its text
   * - Cover points
     - a cover point of the table below is in no checker, or a cover point
       is never hit

A cover point that no test hits stays in and is listed in the known-issues
list as ``known-uncovered:NAME``. Such a point counts as known, and a listed
point that is hit fails the run, so the list stays current.

Cover Points
------------

The cover points that the test plan relies on are given in the following
table. Each is a cover property in the bound checker named.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Cover point
     - Checker
     - Event
   * - ``c_second_iteration_port0`` to ``c_second_iteration_port9``
     - ``grm_xsch_chk``
     - A word granted to an output port by the second matcher iteration,
       one point per output port
   * - ``c_second_iteration_vc0`` to ``c_second_iteration_vc7``
     - ``grm_xsch_chk``
     - The same for an output VC index on any port, one point per VC
   * - ``c_close_with_tail``
     - ``grm_xsch_chk``
     - A sink-stall close of an output VC in the cycle the matcher commits
       that VC's tail word, which the close cancels
   * - ``c_close_after_tail``
     - ``grm_xsch_chk``
     - A sink-stall close of an output VC in the cycle after its tail grant
   * - ``c_eep_granted``
     - ``grm_xsch_chk``
     - An owed EEP granted an output slot
   * - ``c_closed_word_pop``
     - ``grm_xsch_chk``
     - A word whose last owed branch was closed, freed by a commit of its
       own without a read
   * - ``c_abort_at_end``
     - ``grm_conn_chk``
     - A source abort of an input VC in the cycle of its done, when the
       connection still names the packet that has just ended
   * - ``c_mcast_down_branch``
     - ``grm_conn_chk``
     - A multicast accepted with a branch dropped at a down port
   * - ``c_gar_tie``
     - ``grm_conn_chk``
     - A group-adaptive request accepted with two or more of its ports
       granted in one cycle
   * - ``c_lookup_bad_path``
     - ``grm_hdr_chk``
     - A lookup of an invalid path address (10 to 31)
   * - ``c_lookup_bad_route``
     - ``grm_hdr_chk``
     - A lookup of a route entry with an empty port set or an illegal mode
   * - ``c_lookup_no_vc``
     - ``grm_hdr_chk``
     - A lookup with no output VC in the packet's VN
   * - ``c_lookup_parity``
     - ``grm_hdr_chk``
     - A lookup of a VN_MAP or ROUTE entry with bad parity
   * - ``c_lookup_unmapped``
     - ``grm_hdr_chk``
     - A lookup from an unmapped input VC
   * - ``c_lookup_port_down``
     - ``grm_conn_chk``
     - A lookup result spilled because its destination is down or disabled
   * - ``c_spill_every_other_cycle``
     - ``grm_ibuf_chk``
     - A spill that keeps pace with its input: a word discarded, a cycle
       with no word to discard, then the next word
   * - ``c_flush_packet_open``
     - ``grm_rxp_chk``
     - An integrity flush that starts while a packet is open on the port
   * - ``c_drop_channel_range``
     - ``grm_bcst_chk``
     - A broadcast dropped for a channel above 31
   * - ``c_drop_channel_disabled``
     - ``grm_bcst_chk``
     - A broadcast dropped for a disabled channel
   * - ``c_drop_source_mask``
     - ``grm_bcst_chk``
     - A broadcast dropped for a source outside the channel's port mask
   * - ``c_drop_source_babbling``
     - ``grm_bcst_chk``
     - A broadcast dropped because its source is marked babbling
   * - ``c_drop_repeat``
     - ``grm_bcst_chk``
     - A broadcast dropped as a repeat of a known sequence
   * - ``c_drop_rate``
     - ``grm_bcst_chk``
     - A broadcast inside the rate window, which marks its source babbling
   * - ``c_drop_output_full``
     - ``grm_bcst_chk``
     - A broadcast copy dropped at a full output buffer

Results
-------

In the clean-clone run of ``.ci/run`` on the RTL of this release, ``make
coverage`` counted the passing runs of ``make test`` and split the points
by type. The shipped RTL reaches 838 of 841 lines (99.6 %) and 835 of 844
branches (98.9 %). The files below 100 % are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``grm_xsch_credit.sv``
     - 18 of 20, 90.0 %
     - 8 of 8
   * - ``grm_stat.sv``
     - 37 of 38, 97.4 %
     - 48 of 48
   * - ``grm_ibuf_lists.sv``
     - 37 of 37
     - 34 of 36, 94.4 %
   * - ``grm_cfg_scrub.sv``
     - 35 of 35
     - 36 of 38, 94.7 %
   * - ``grm_ibuf_free.sv``
     - 25 of 25
     - 21 of 22, 95.5 %
   * - ``grm_cfg_inband.sv``
     - 87 of 87
     - 89 of 92, 96.7 %
   * - ``grm_cfg_tables.sv``
     - 124 of 124
     - 121 of 122, 99.2 %

The figures below were measured by ``make coverage`` on seed 1, with the
random top-level tests on their listed seeds, on the RTL before the timing
changes of this release and before the spill, timeout and routing-error
fixes. They have not been taken again since. The 66 passing runs are
counted, and the six known failures of that RTL are not. The 28 excluded
points sit in the 10 rows of the exclusion table. At the time a point was
counted as a line only for a straight-line block and as a branch otherwise,
so the case items and the paths past a ``$fatal`` are among the branches
below. Figures split by type, as ``make coverage`` now checks them, have not
yet been taken.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Scope
     - Lines
     - Branches
     - Total
   * - Shipped RTL, 31 files with points
     - 430 of 430, 100 %
     - 1,037 of 1,046, 99.1 %
     - 99.4 %

Every file reaches 100 % except the five in the following table, which
also names the arms no test reaches.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - File
     - Total
     - Arms never reached
   * - ``grm_cfg_scrub.sv``
     - 97.3 %
     - A commit with no check in flight (line 186) and the saturated repair
       count (line 259)
   * - ``grm_ibuf_lists.sv``
     - 97.5 %
     - The bypass of a link entry read in the cycle it is written (line
       185) and the deferred free of a retired word (line 452)
   * - ``grm_ibuf_free.sv``
     - 97.9 %
     - Two free ports naming one address in one cycle, an error check that
       no test provokes (line 174)
   * - ``grm_cfg_inband.sv``
     - 98.3 %
     - A reply aborted by port 0 going down while it is read, taken or
       formed (lines 567 to 569). Only the abort during sending is reached.
   * - ``grm_cfg_tables.sv``
     - 99.4 %
     - A scrub that clears a live source timeout limit (line 652)

Every cover point of the table above is hit except ``c_close_with_tail``,
which is listed in the known-issues list. The least hit are
``c_branch_dead_in_packet`` and ``c_close_after_tail`` (3 hits each) and
``c_flush_packet_open`` (24 hits).

On the shared eight-core machine of these runs, at a load of 15 to 23, the
coverage build of the top-level testbench took 41 min 27 s. The twelve unit
builds ran one after another beside it for 50 min 40 s in all, part of
their objects taken from ccache, and every build was done about 42 minutes
after the first began. The 72 test runs took 16 min 3 s. These builds were
made apart from those of ``make test`` at the time. The full test command,
with ``make test`` and ``make coverage`` sharing one build of each
testbench, took 40 min 42 s in a clean clone through ``.ci/run``. Since
the split C++ of the top level compiles as separate objects, the same
command took 22 min 44 s, within the half-hour aim. The run times of its
steps are given in the known issues.


Formal Proofs
=============

Harness
-------

The proofs run in SymbiYosys on a reduced build with ``GRM_NUM_PORTS`` = 3,
``GRM_NUM_VCS`` = 2, ``GRM_NUM_VNS`` = 2 and ``GRM_BUF_WORDS`` = 64, the
smallest power of two that holds the quota and reserve words of two VCs.
Port 0 is the configuration port, so ports 1 and 2 carry the traffic. The
harness ``grm_fv_top`` applies reset in the first cycle and keeps the
configuration at its reset values: APB and broadcast are idle, ``link_up``
is high and every VC v is in VN v. Packets use path addresses 1 and 2, and
first bytes of 10 to 255 make packets that must be spilled at their lookup.

The codecs follow the rules of the interface specification. A word is sent
only with a credit and while ``port_ready`` is high, it is framed correctly
and no packet is empty. A sink grants at most eight words ahead on each VC,
and only while its port is ready.

The solver chooses a tracked input VC, a destination and the packet to
track among the packets of that VC to that destination. Bits [7:6] of every
cargo byte give its origin: another input VC, a packet of the tracked VC
before the tracked one, the tracked packet or a packet after it. Bits [5:0]
of the tracked packet's bytes hold the byte index, and the cargo of a packet
to be spilled has them all set. The switch examines only the first byte of a
packet, so the colours restrict no behaviour of it. The proofs also fix the
other bits of untracked cargo and drive zeros on receive pins without
``rx_valid``, to spare the solver free bits. The tracked packet has at least
two bytes and at most 63.

The RAM wrappers are replaced by array models with the same timing, and the
SECDED encoder and decoder by a pass-through, because the proofs inject no
upset. ``grm_fv_secded`` proves the round trip of the real encoder and
decoder that this relies on.

Results
-------

``make formal`` runs four tasks at a time with one solver thread each, prints
the result, depth and time of each and fails on a failed, undecided or
errored task. A bounded proof holds for every input sequence of its depth
from reset. The proofs and their results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 22 18 20

   * - Property
     - Scope
     - Depth
     - Result
   * - Tracked packet whole and in order: every byte once and in sequence,
       its end marker at its own length and of its own value
     - ``grm_top``, task ``data``
     - BMC, 19 cycles
     - pass
   * - No interleaving: no other word inside the tracked packet on its
       output VC, and no tracked byte outside it
     - ``grm_top``, task ``data``
     - BMC, 19 cycles
     - pass
   * - Order per input VC and output VC: no earlier packet of the tracked VC
       after it, no later packet before it, on the VC of its VN
     - ``grm_top``, task ``data``
     - BMC, 19 cycles
     - pass
   * - Spilled packets never leave the switch, every output word well
       framed
     - ``grm_top``, task ``data``
     - BMC, 19 cycles
     - pass
   * - Nothing duplicated: end markers on each output VC never exceed the
       packets accepted for it. No word without a transmit credit, and no
       receive credit while ``port_ready`` is low.
     - ``grm_top``, task ``count``
     - BMC, 19 cycles
     - pass
   * - Progress: in an empty switch with the sink granting credit, the
       tracked packet's first word leaves by cycle 10 and its end marker by
       cycle 12 + n for n input words sent back to back
     - ``grm_top``, task ``latency``
     - BMC, 19 cycles
     - pass
   * - Reachability of the tracked packet's delivery, of its delivery in an
       empty switch, of its start with another packet owed on its output VC
       and of another word on that VC while it waits
     - ``grm_top``, task ``cover``
     - cover, 20 cycles
     - reached by cycle 17
   * - Every grant leaves the crossbar once, with the read word of its input
       port
     - ``grm_xbar``
     - induction, k = 4
     - pass
   * - SECDED round trip: a clean word unchanged, every single upset
       corrected, every double upset fatal
     - ``grm_secded_enc``, ``grm_secded_dec``
     - combinational, every input
     - pass

For the progress bound the switch is empty when every packet accepted
before the tracked head has been delivered whole and no packet has been
spilled since reset, because a spill leaves no mark on the pins. Cycle 0 is
the cycle of the tracked head on the receive pins, as in the latency figure
of the interface specification. The sink grants credit when it tops up its
eight words ahead in every cycle. The end-marker bound allows the tail its
10 cycles and two more for the second word of a deleted tail, which is owed
and passes through the whole matcher pipeline on its own once the tail has
committed (``TAIL_OWED`` of the harness).

The first output word of a packet can leave at cycle 16 after reset, so the
19-cycle bound covers initialization, the first packets of every input VC and
the first words of the tracked packet. Each further cycle of depth more than
doubles the solver time of the whole switch, which is three to eight minutes
per task at 19 cycles. Longer packets, full buffers and sustained contention
remain with the simulation tests.

A crossbar fault that inverts one cargo bit of every tail word, applied to a
copy of the source, is found by task ``data`` at cycle 16 in five minutes.

The proofs do not cover the spill and routing-error counts (no counter is
read), timeouts, link loss, disable and flush, logical addresses, multicast
and configuration changes. Of the unit proofs planned for a switch too large
to prove whole, only the crossbar's is done. The word lists of the input
buffer and the output VC ownership of the allocator are checked by their
bound checkers in simulation only.

Each property is also written as a concurrent assertion in its harness, and
the crossbar's also in its bound checker (``grm_xbar_chk``), which every
simulation runs. ``unit_fv`` runs the three harnesses in Verilator at the reduced sizes with
random traffic, backpressure, spilled packets and tracked packets in a busy
and in an empty switch, and checks after every episode that the switch
drained with every packet delivered.

Deliberate Test Faults
======================

``make mutants`` measures how well the unit tests catch faults. Every row of
``dv/mutants/mutants.tsv`` is a deliberate test bug, a one-line fault in a
file of the shipped RTL. ``scripts/mutant_run.sh`` applies each one to a copy
of the source in the build folder, never to the source itself, builds the
unit testbench that the row names in that copy and runs it on seed 1. A row
whose line has moved is found by its text where that text occurs once, and
otherwise it is reported as gone.

A fault is killed when its test fails through a check, an assertion or the
testbench's cycle watchdog, and the run names which of them it was. A build
error, a crash of the simulator and a wall-clock time-out of 20 minutes are
not kills. Such a row fails the run, as a survivor does that is not waived.
A survivor is waived in ``dv/mutants/waivers.tsv`` only with the reason for
which no test can tell it from the source, and at most two rows may be
waived. ``MUTANT_JOBS`` copies are built at a time, half the cores unless
set, each with two compiler jobs.

The rows and their results are given in the following table. Every row was
run on the RTL of this release by ``make mutants``, each on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 8 26 10 16 40

   * - ID
     - File
     - Class
     - Test
     - Result
   * - M01
     - ``grm_txp.sv``
     - control
     - ``unit_txp``
     - Killed by a check of the testbench: 623 words charged and 622 sent on VC 4 at cycle 7,375
   * - M02
     - ``grm_ibuf_space.sv``
     - control
     - ``unit_ibuf``
     - Killed by the assertion ``a_fifo_matches_words`` of ``grm_ibuf_chk``
   * - M03
     - ``grm_ibuf_free.sv``
     - control
     - ``unit_ibuf``
     - Killed by a check of the testbench: an unexpected integrity error at cycle 14,467
   * - M04
     - ``grm_ibuf_free.sv``
     - control
     - ``unit_ibuf``
     - Killed by the assertion ``a_fifo_no_overflow`` of ``grm_ibuf_chk``
   * - M05
     - ``grm_ibuf.sv``
     - control
     - ``unit_ibuf``
     - Killed by a check of the testbench: an unexpected integrity error at cycle 5
   * - M07
     - ``grm_txp.sv``
     - control
     - ``unit_txp``
     - Killed by a check of the testbench: a statistics event for a word on VC 2 at cycle 5
   * - M08
     - ``grm_txp.sv``
     - control
     - ``unit_txp``
     - Killed by a check of the testbench: a word charged and not sent on VC 2 at cycle 5
   * - M10
     - ``grm_secded_enc.sv``
     - data
     - ``unit_secded``
     - Killed by a check of the testbench: a code word of weight 2 for data bits 41 and 71
   * - M11
     - ``grm_ibuf_free.sv``
     - data
     - ``unit_ibuf``
     - Killed by the assertion ``a_occupancy_sum`` of ``grm_ibuf_chk``
   * - M12
     - ``grm_cfg.sv``
     - data
     - ``unit_cfg``
     - Killed by a check of the testbench: PSLVERR on a write to 0x0010
   * - M13
     - ``grm_ibuf_free.sv``
     - data
     - ``unit_ibuf``
     - Killed by a check of the testbench: a word of VC 2 read with the wrong data at cycle 96
   * - M16
     - ``grm_cfg.sv``
     - data
     - ``unit_cfg``
     - Killed by a check of the testbench: an access to 0x2FCC with no wait state where 3 are due
   * - M17
     - ``grm_rxp.sv``
     - data
     - ``unit_rxp``
     - Killed by a check of the testbench: a buffer write with wrong head and tail flags at cycle 6
   * - M18
     - ``grm_stat.sv``
     - data
     - ``unit_stat``
     - Killed by a check of the testbench: a wrong read of 0x0018 at cycle 494
   * - M19
     - ``grm_tmo_timer.sv``
     - control
     - ``unit_tmo``
     - Killed by a check of the testbench: the sink timer of <4,3> not served within 8 cycles
   * - M20
     - ``grm_tmo_timer.sv``
     - data
     - ``unit_tmo``
     - Killed by a check of the testbench: the source timer of <4,6> fired with no expiry pending
   * - M21
     - ``grm_bcst.sv``
     - control
     - ``unit_bcst``
     - Killed by a check of the testbench: bc_tx_valid of port 2 asserted at cycle 27
   * - M24
     - ``grm_cfg_inband.sv``
     - control
     - ``unit_cfg``
     - Killed by a check of the testbench: the in-band engine not done after 40,000 cycles
   * - M26
     - ``grm_cfg_inband.sv``
     - data
     - ``unit_cfg``
     - Killed by a check of the testbench: an unexpected reply on VC 2
   * - M29
     - ``grm_bcst.sv``
     - data
     - ``unit_bcst``
     - Killed by a check of the testbench: a time strobe event at cycle 3
   * - M30
     - ``grm_xsch_credit.sv``
     - data
     - ``unit_xsch``
     - Killed by a check of the testbench: a second word on output VC (8,1) with none owed at cycle 4,636
   * - M31
     - ``grm_cfg_inband.sv``
     - control
     - ``unit_cfg``
     - Killed by the assertion ``a_inband_park_free`` of ``grm_cfg_chk``
   * - M32
     - ``grm_conn_ovc.sv``
     - control
     - ``unit_conn``
     - Killed by the assertion ``a_owner_known`` of ``grm_conn_chk``
   * - M33
     - ``grm_ibuf.sv``
     - data
     - ``unit_ibuf``
     - Killed by a check of the testbench: 155 spilled packets counted on VC 0 where 156 are due
   * - M34
     - ``grm_cfg_inband.sv``
     - data
     - ``unit_cfg``
     - Killed by a check of the testbench: the in-band engine not done after 40,000 cycles
   * - M35
     - ``grm_rxp.sv``
     - data
     - ``unit_rxp``
     - Survived and waived, because the search reads bits that do not exist as X, takes no branch on them and finds the same VC
   * - M36
     - ``grm_tmo_timer.sv``
     - control
     - ``unit_tmo``
     - Killed by a check of the testbench: the source timer of <4,6> fired with no expiry pending
   * - M37
     - ``grm_conn.sv``
     - control
     - ``unit_conn``
     - Killed by a check of the testbench: 11 packets lost a branch where none should
   * - M38
     - ``grm_conn_accept.sv``
     - data
     - ``unit_conn``
     - Killed by the assertion ``a_one_accept`` of ``grm_conn_chk``
   * - M39
     - ``grm_ibuf_lists.sv``
     - data
     - ``unit_ibuf``
     - Killed by a check of the testbench: a link error not reported once at cycle 16,243

Matcher Pipeline Faults
-----------------------

The top-level tests of the matcher pipeline (the ``pipe_*`` entries of
``dv/tests/top_tests.txt``) have deliberate test bugs of their own in
``dv/mutants/pipe_mutants.tsv``. Each row is a one-line fault, written by
hand in the logic that its tests are about, and names the tests that must
catch it. The rows are run outside ``make mutants`` and CI, because every
row needs a top-level build of its own, by
``scripts/mutant_run.sh -t dv/mutants/pipe_mutants.tsv``, which builds each
fault once in a copy and runs every test of its row on seed 1. A row is
caught on the same terms as in section Deliberate Test Faults. The faults are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 22 38 32

   * - ID
     - File
     - Fault
     - Tests
   * - P01
     - ``grm_xsch_req.sv``
     - A request with one charged grant in flight looks for one credit
       instead of two
     - ``pipe_last_credit``, ``pipe_credit_stream``,
       ``pipe_short_contention``, ``pipe_stress``
   * - P02
     - ``grm_xsch_req.sv``
     - An owed EEP or second word no longer holds back the next word of its
       output VC
     - ``pipe_deleted_straight``, ``pipe_short_contention``,
       ``pipe_repeated_close``, ``pipe_spill_second_word``
   * - P03
     - ``grm_xsch_req.sv``
     - The source timer runs while a grant of its VC is in flight
     - ``pipe_source_limit``, ``pipe_source_run``
   * - P04
     - ``grm_xsch.sv``
     - A close or a port going down no longer kills the final grant that
       it meets
     - ``pipe_cut_alternate``, ``pipe_inflight_cut``,
       ``pipe_down_inflight``, ``pipe_abort_inflight``,
       ``pipe_flush_waiting``, ``pipe_stress``
   * - P05
     - ``grm_txp.sv``
     - A second word discarded by a close is not reported to the spill
       count
     - ``pipe_spill_second_word``, ``pipe_spill_interleaved``
   * - P06
     - ``grm_conn.sv``
     - A flush keeps the waiting requests of its port
     - ``pipe_flush_waiting``
   * - P07
     - ``grm_xsch_credit.sv``
     - An owed EEP or second word is paid without a credit
     - ``pipe_stall_rate``, ``pipe_repeated_close``
   * - P08
     - ``grm_sched_pkg.sv``
     - A deleted head that is not the tail is charged a credit
     - ``pipe_deleted_heads``, ``pipe_credit_stream``,
       ``pipe_deleted_straight``
   * - P09
     - ``grm_sched_pkg.sv``
     - A new owner is held off from seven owed EEPs instead of five
     - ``pipe_many_closes``
   * - P10
     - ``grm_xsch_req.sv``
     - An owner that has sent no word does not run the sink timer
     - ``pipe_bare_eep``
   * - P11
     - ``grm_txp.sv``
     - An output holding a second word of a forgotten packet ignores the
       discard of a peer that holds another second word of that packet
     - ``pipe_spill_branches_late``, ``pipe_spill_forgotten``
   * - P12
     - ``grm_txp.sv``
     - A second word dropped when the port goes down is not reported to the
       spill count
     - ``pipe_spill_port_down``
   * - P13
     - ``grm_txp.sv``
     - A second word of a forgotten packet that was already counted is
       counted again when it is discarded
     - ``pipe_spill_branches_late``, ``pipe_spill_forgotten``
   * - P14
     - ``grm_xsch.sv``
     - The owed-EEP hold does not reach the allocator
     - ``pipe_many_closes``
   * - P15
     - ``grm_xsch.sv``
     - A port going down no longer cancels a grant at the commit, where
       only a close still does
     - ``pipe_cut_pending_down``
   * - P16
     - ``grm_txp.sv``
     - The transmit port keeps sending granted words for one cycle after
       its port is disabled
     - ``pipe_cut_pending_disable``
   * - P17
     - ``grm_xsch.sv``
     - A sink close no longer cancels a grant at the commit, where only a
       port going down still does
     - ``pipe_cut_pending_close``
   * - P18
     - ``grm_txp.sv``
     - A word dropped with its port is not reported to the spill count
     - ``pipe_spill_dropped_tail``
   * - P20
     - ``grm_xsch.sv``
     - A sink close no longer cuts a grant in iteration 1, where only a
       port going down still does
     - ``pipe_cut_pending_close``
   * - P21
     - ``grm_xsch.sv``
     - A source abort or a flush cancels the grant of its VC at the
       commit but no longer kills the later grants of that VC in flight
     - ``pipe_abort_inflight``, ``pipe_flush_waiting``
   * - P22
     - ``grm_xsch.sv``
     - A grant cut in iteration 1 still stands in the next stage
     - ``pipe_inflight_cut``
   * - P23
     - ``grm_txp.sv``
     - The transmit port takes the slot of the cycle in which ``link_up``
       falls
     - ``pipe_down_inflight``
   * - P24
     - ``grm_txp.sv``
     - A held second word takes as peers the held second words of
       forgotten packets with the same packet number
     - ``pipe_spill_forgotten``
   * - P25
     - ``grm_xsch_req.sv``
     - A VC still requests when the done of one packet meets the tail of
       the next in flight, and its next word takes the connection of the
       packet in flight
     - ``pipe_short_contention``
   * - P30
     - ``grm_xsch.sv``
     - The source timer runs in the cycle of an iteration 1 accept of its
       VC
     - ``pipe_source_limit``, ``pipe_source_run``
   * - P31
     - ``grm_tmo.sv``
     - The source timer expires one cycle early
     - ``pipe_source_limit``, ``pipe_source_run``
   * - P32
     - ``grm_xsch.sv``
     - A sink close landing in the cycle after its branch ended is taken
     - ``sink_close_after_abort``
   * - P33
     - ``grm_xsch.sv``
     - An abort does not end the owner's use of its output VCs
     - ``sink_close_after_abort``
   * - P34
     - ``grm_xsch.sv``
     - The sink run formed in the cycle of an end is kept
     - ``sink_close_after_abort``
   * - P35
     - ``grm_conn_ovc.sv``
     - The allocator takes the closes that the matcher voids
     - ``sink_close_after_abort``
   * - P36
     - ``grm_bcst.sv``
     - A message sees the ``BABBLE`` flags after a clear of its arrival
       cycle
     - ``bcst_babble_clear_arrival``

The results below were measured on the RTL and tests of commit 5d698c0,
each row by ``scripts/mutant_run.sh`` with a build of its own and each test
on seed 1. Rows P01 to P03, P05, P07 to P10, P12 to P14 and P23 to P25 have
not been run on this RTL, and rows P32 to P36 have not been run. The earlier results of P01 to P14 were measured
on the matcher before its early requests and no longer apply. The results
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - ID
     - Caught by
     - Not caught by
   * - P04
     - ``pipe_cut_alternate``, by the assertion ``a_cancel_later_first``
       of the matcher's checker
     - ``pipe_inflight_cut``, ``pipe_down_inflight``,
       ``pipe_abort_inflight``, ``pipe_flush_waiting``, ``pipe_stress``
   * - P06
     - ``pipe_flush_waiting``, by the assertion ``a_flush_drops`` of the
       connection allocator's checker
     - none
   * - P11
     - ``pipe_spill_branches_late``
     - ``pipe_spill_forgotten``
   * - P15
     - ``pipe_cut_pending_down``, by the assertion ``a_slot_port_up`` of
       the matcher's checker
     - none
   * - P16
     - ``pipe_cut_pending_disable``, by the assertion ``a_send_port_up``
       of the transmit port's checker
     - none
   * - P17
     - none
     - ``pipe_cut_pending_close``
   * - P18
     - ``pipe_spill_dropped_tail``, by its counter check (spill counter of
       <1,3> reads 7, expected 8, cycle 5,551)
     - none
   * - P20
     - ``pipe_cut_pending_close``, by the assertion
       ``a_commit_not_spilling`` of the input buffer's checker (port 1
       commits VC 6 while it spills, at 70,865 ns)
     - none
   * - P21
     - none
     - ``pipe_abort_inflight``, ``pipe_flush_waiting``
   * - P22
     - ``pipe_inflight_cut``, by the scoreboard in the source sweep (a cut
       packet of 40 bytes + EEP on <4,6> differs from packet 26 of <1,6>
       at byte 39, cycle 3,794)
     - none
   * - P23
     - ``pipe_down_inflight``, by the assertion ``a_drop_per_lost_word``
       of the transmit port's checker (a lost slot word of port 5 with no
       drop report, at 16,327 ns)
     - none
   * - P24
     - ``pipe_spill_forgotten``, by its counter check (spill counter of
       <1,5> reads 1, expected 2, cycle 1,496)
     - none
   * - P30
     - none
     - ``pipe_source_limit``, ``pipe_source_run``
   * - P31
     - none
     - ``pipe_source_limit``, ``pipe_source_run``

P04 is masked for unicast traffic to one port, because the commit tests
the port again, and shows only when one VC sends short packets alternately
to two ports while the first of them is cut, as ``pipe_cut_alternate``
does. P17 cannot be seen in ``pipe_cut_pending_close``, as found by
reading. The sink close reaches the matcher while the grant that uses the
new credit is still in iteration 1, where the cut of the closed port
removes it, so the changed commit never meets that grant. P20 places the
same fault in iteration 1, where the test catches it.

P21 survives both of its tests, and the reason has not been confirmed. By
reading, the source timer does not run while a grant of its VC is in
flight, so a source abort can meet a later grant of its VC only when the
next word reaches the window in the cycle before the abort, which neither
test stages, and the flush of ``pipe_flush_waiting`` meets a packet that
waits without a grant. P31 survives both tests of the source timer, which
do not yet see a source timer that expires one cycle early. The lines of
P03 and P30 were rewritten when the source timer was made to run through a
late multicast branch, so both rows no longer apply, and no row has yet
been written for the new lines.

P22 to P25 give ``pipe_inflight_cut``, ``pipe_down_inflight``,
``pipe_spill_forgotten`` and ``pipe_short_contention`` a fault of their own
logic, because no earlier row is known to be caught by these tests. P22 is
caught by its test. P23 (a slot taken as ``link_up`` falls) and P24 (peers
found among the forgotten packets of the same number) were run on the RTL
and tests of commit 583aa1d, which adds the transmit port's drop before a
``port_ready`` fall and the input buffer's cut mark to 5d698c0, and each is
caught by its test. P25 (the request that follows a done and a tail in
flight) has not been run. P30 and P31 were run only against the source
tests of 5d698c0, before their edge sweeps.

The specification defines the source timer by its run condition, whose
first cycle lies inside the switch. At the pins it forbids a cut while no
gap between two words on the receive pins exceeds the limit, and it requires
one once the next word comes in the limit plus one cycles or more after
the last word left. A credit sampled at a clock edge can carry its word from
that cycle on, so a next word sampled within the limit of the credit of a
held word must not cut either. Between these bounds the edge of the cut may
lie anywhere within the latency of a word through the switch, so a fault
that moves the edge by one cycle is caught only where the edge meets one of
the bounds or where it moves differently for different limits. On the RTL
of this release ``pipe_source_limit`` finds the cut from 6 cycles past the
limit under each of its six limits, for a pause after the head and after
three words, and ``pipe_source_run`` finds it from 2 cycles past the limit
when the last word before the pause waits for credit. Both pass. A held
case of ``pipe_source_run`` sends more words than the codec holds credits
for and checks that its last word left after the credit release, so that
words really wait in the buffer through the pause.

``pipe_source_limit`` also runs a source limit of one cycle with packets sent back to back, where
any cut is an error. The source sweep of ``pipe_inflight_cut`` requires a
cut once the next word arrives more than the limit plus one cycle after the
last word left, with the EEP within the limit plus 16 cycles, and its sink
sweep requires a closed packet to end after exactly the five words carried
by the held credits. Every test that cuts branches checks that no output VC
is left with a packet without its end word. Each ``pipe_stress`` round ends
with a forced source stall that must cut one branch.
``pipe_cut_pending_down``, ``pipe_cut_pending_disable`` and
``pipe_cut_pending_close`` cut a VC that streams a long packet to a loaded
output port, over 150 timings each.

Performance Figures
===================
The performance targets of the interface specification are measured by the
make targets in the following table. Each prints its figures and fails when
the target is missed. They run outside ``make test`` because of their length.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Measurement
   * - ``make rate``
     - Port 1 VC 0 sends back-to-back packets of one size, whole and
       deleted, to port 2 from an unpaced codec whose queue is topped up
       every cycle, so that it sends whenever it holds a credit. The rate is
       input words per cycle of the packets that end at port 2 in a window
       of 2,400 cycles starting 900 cycles after the first packet of the
       size is queued, taken from the first end in the window to the last,
       against the line rate of that size. The window
       must hold at least 64 packets and the source must have a word ready
       in every cycle of it. The line rate is checked only with
       ``+check_target``, so ``rate_one_vc`` in ``make test`` checks the
       scoreboard, counters and checkers alone. The one-word, 16-byte and
       24-byte figures are printed apart.
   * - ``make throughput``
     - Every link port's open-loop source generates packets of 16 to 2,048
       bytes at line rate to uniform link ports and VCs, codecs never
       stalling (interface specification, section Performance). Over
       200,000 cycles after 10,000 cycles of warm-up, every output must
       deliver 99 % of the words generated for it and every source must
       have 99 % of its generated words accepted. The peak depth of every
       source queue is printed.
   * - ``make isolation``
     - The same traffic, run twice from reset with one seed: once free and
       once with VN 0 stalled at port 1 (the codec returns no credit). The
       packet signatures of every source must be equal in both phases, and
       the words delivered per VN in the window must change by less than
       1 % for every other VN. ``isolation_replay`` in ``make test`` runs
       both phases free over 20,000 cycles and requires a change of exactly
       0 on every VN.
   * - ``make min_packet``
     - Every link port's open-loop source sends packets of one size to the
       next link port on its VCs in turn, for every size from 16 to 40
       bytes. A size holds line rate when every source has 99 % of its
       generated words accepted over 5,000 cycles. The figure is the smallest size from which every
       larger size of the sweep holds, against 24 bytes.
