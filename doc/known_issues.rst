.. ============================================================================
.. known_issues.rst : open issues, missing features and failing tests
.. ============================================================================

=========================
Grommet-RSW Known Issues
=========================

.. sectnum::

Open Design Gaps
================

Every unit of the specification is in the RTL and wired into ``grm_top``.
The gaps below remain in the units as they stand.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Gap
     - State today
   * - Requests of a flushed port
     - A flush aborts each connection of the port in turn, so every branch
       of a cut packet closes with an owed EEP, and a next connection taken
       up during the flush is closed on the following turn. A request of a
       flushed packet that still waits for its output VCs when the flush
       ends is granted later, and the first packet sent on that VC after the
       flush then leaves on the flushed packet's route. The allocator does
       not yet drop the requests and lookup results of a flushed port.
   * - Spill count of a multicast that keeps branches
     - A multicast whose branch is closed by its sink timer while its other
       branches take the rest of the packet is not counted as spilled,
       because the input buffer discards none of its words. The allocator
       marks the cut, but the counter takes spills from the input buffer
       alone.
   * - Multicast source stall with words held
     - The source-stall timer of a multicast also runs while words wait
       that no branch has received. A branch out of credit holds the other
       branch to a word ahead of it, so the timer cuts both branches of a
       source that has not stalled (see ``source_held_words``).
   * - Route entries with bad parity
     - A lookup uses a live ``ROUTE`` entry whose parity is bad instead of
       treating it as invalid (see ``route_errors`` and
       ``route_error_kinds``).
   * - Routing errors for a port that is down
     - A packet spilled at its lookup because its destination port is down
       is counted as spilled and not as a routing error (see
       ``route_error_kinds``).
   * - Owed EEPs per output VC
     - Each output VC counts up to seven owed EEPs. Closes of further new
       owners before a credit returns would lose EEPs, and the matcher's
       checker flags the overflow.
   * - Broadcast settings in flight
     - A commit of a BCAST entry or a ``BC_QUIET`` write applies at once,
       also to a message already taken, and the specification does not
       give the cycle from which it applies.
   * - In-band engine rate
     - The engine receives a command packet with at most two credits
       outstanding and sends one reply word every two cycles, so a 64-word
       packet takes a few hundred cycles. No rate is specified for
       configuration traffic.
   * - ``TIME_LO`` and ``TIME_HI``
     - The two halves are not captured together, so software rereads
       ``TIME_HI`` as the specification states.

Failing Tests
=============

Each test below runs in ``make test`` and fails today. The runner counts it
as a known failure, and a known failure that passes fails the run, so the
list stays current. A name without a seed covers every seed of the test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``known-fail:mixed_traffic:1``
     - Packet 20 from <7,6>, an address-only packet to port 5, is not
       delivered, and packet 23 from the same input arrives on <5,5> ahead
       of it (cycle 3745). The same error follows the transmit errors in a
       run of the RTL before the ``link_up`` fix, so it was hidden by them.
       The packet's only word is granted on its connection to port 5 in
       cycle 3455, and its output word holds EOP alone, as do other
       address-only packets waiting on <5,5>, so the testbench may match it
       to one of those.
   * - ``known-fail:mixed_traffic:3``
     - A packet of one data byte (0xBC) and EOP arrives on <1,1> where no
       packet is expected (cycle 4024).
   * - ``known-fail:rate_one_vc``
     - Back-to-back packets on one VC of one, two, three, four and eight
       words take 4, 4, 4, 6 and 10 cycles each (0.251, 0.502, 0.751, 0.668
       and 0.801 words per cycle on seed 1), where the hand-over between
       packets must cost no slot. See the missed targets.
   * - ``known-fail:route_errors``
     - A packet to a live ``ROUTE`` entry whose parity bit is forced wrong
       is delivered on <5,2> where it must be spilled and counted as a
       routing error (cycle 459).
   * - ``known-fail:route_error_kinds``
     - Packets spilled for a disabled destination are not counted as
       routing errors (each input port reads two short, port 1 reads 10
       where 12 are expected in cycle 2068 of seed 1), and packets to live
       single, multicast and group-adaptive entries with bad parity are
       delivered (from cycle 2572).
   * - ``known-fail:source_held_words``
     - With one credit on the deleting branch, the other branch is closed
       with EEP after 3 of 8 words (reported in cycle 790 of seed 1) while
       five words wait that no branch has received.

Missed Targets
==============

The performance targets below are missed by today's RTL. Each figure is
printed by the make target named, which fails while the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 24 26

   * - Target
     - Required
     - Measured
     - Make target
   * - Throughput, eight link ports at line rate, uniform destinations
     - 99 % of offered load on every output
     - 95.35 % on the worst output (96.0 % with the matcher before the
       request, grant and accept rework)
     - ``make throughput``
   * - Isolation, one VN stalled at one sink
     - every other VN changes by less than 1 %
     - 1.51 % (VN 4 gains words while VN 0 is stalled; 0.84 % before the
       matcher and allocator rework)
     - ``make isolation``
   * - One VC of back-to-back 16-byte packets
     - line rate, 0.977 words per cycle
     - 0.751
     - ``make rate``
   * - One VC of back-to-back 24-byte packets
     - line rate, 0.930 words per cycle
     - 0.668
     - ``make rate``
   * - One VC of back-to-back one-word packets
     - line rate, 0.814 words per cycle
     - 0.251
     - ``make rate``
   * - Smallest packet at line rate on all eight link ports
     - 24 bytes
     - none from 16 to 64 bytes (64-byte packets reach 98.06 %)
     - ``make min_packet``

The one-VC rates of 16 and 24-byte packets reached line rate with the
one-stage allocator and the reworked matcher together. The two-stage
allocator was adopted because its single arbitration level per cycle is
needed for the clock, and the hand-over is to be moved a cycle earlier in
the allocator.

Synthesis and Timing
====================

``make synth`` has not produced a netlist of the full block. Two runs were
made on the RTL before the matcher and allocator rework. With
``SYNTH_HIERARCHICAL=1`` the flow's first coarse synthesis spent over 20
minutes in Yosys's SAT-based ``share`` pass. Flat, with ``-noshare`` added
to ``SYNTH_ARGS``, it passed the coarse steps and then spent over 100
minutes extracting the design for ABC's technology mapping. Both were
stopped. The worst slack at either corner and the cell count of the full
block are therefore not known. The allocator's generic-gate depth fell from
168 to 45 levels with its split into two stages, at a larger raw cell count
(about 396,000 Yosys generic cells against 294,000 before).

Checks Not Yet in CI
====================

Coverage, the formal proofs at small sizes and ``make pnr`` are not run
yet. The performance figures run outside ``make test`` because each takes
minutes. The Verilator lint of the build with the bound checkers is not part
of ``make lint``, because it takes several minutes more. The checkers are
compiled with every simulation and checked there by slang.

``make -j4 lint test elab mutants`` takes 16 min 54 s on eight cores in a
clean clone, past the aim of ten minutes. The Verilator lint alone takes
about four minutes in one thread, and the top-level build about seven.

``make elab`` reads the RAM wrappers as black boxes, because their
simulation models stand in for IHP macros in the shipped build.

Area
====

The stall timers (``grm_tmo``) were synthesized alone with Yosys and ABC
onto the typical-corner SG13G2 library. The 160 timers and their port
arbiters take 23,781 cells, of which 3,900 are flip-flops, and 0.37 mm2 of
cell area, about 149 cells per timer. Each timer holds a 20-bit count of
its run cycles and compares it with its port's live limit, so a limit
committed during a stall applies at once.
