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
   * - Spill end not reported
     - The allocator holds a VC's next connection until the input buffer
       reports the end of a spill on ``ibuf_conn_spilling``. The input buffer
       does not drive it yet, so ``grm_top`` ties it low. The matcher
       requests only the head of a connection whose packet has not started,
       so words of a spilled packet are never sent on the next connection,
       but the next connection can wait behind the spill.
   * - Multicast source stall
     - A source-stall timeout of a multicast whose branches are at
       different words closes one branch with EEP where the specification
       closes every branch (see ``source_stall``).
   * - Open branches after an integrity flush
     - A flush empties the input buffer, and packets of the flushed port
       that have already started on an output VC are not all ended there
       (see ``integrity_flush``).
   * - Transmit after ``link_up`` falls
     - An output port can still drive ``tx_valid`` in the second cycle
       after its ``link_up`` falls (see ``mixed_traffic``).
   * - Owed EEP of a new owner
     - Each output VC holds one owed-EEP flag, so a close of a new owner
       while the previous owner's EEP is still owed loses one EEP. A sink
       close in the cycle the second word of a deleted tail is granted sends
       that word and still owes an EEP, giving an EEP-only packet.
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
   * - ``known-fail:unit_xsch``
     - The unicast, multicast and mixed phases pass on seeds 1 to 3, and the
       phase that closes branches fails. On seeds 1 and 3 the matcher's
       checker reports a word sent twice to one branch shortly after a
       packet that lost a branch spills its last word; on seed 2 the
       testbench keeps the second word of a deleted tail owed after its
       branch was closed. It is not yet known whether the checker, the
       testbench or the matcher is at fault. The matcher's deliberate test
       faults are left out of ``make mutants`` until it passes.
   * - ``known-fail:mixed_traffic``
     - An output port drives ``tx_valid`` in the second cycle after its
       ``link_up`` falls (port 1 in cycle 1374 of seed 1, port 9 in cycle
       1592 of seed 2, port 3 in cycle 1476 of seed 3).
   * - ``known-fail:rate_one_vc``
     - Back-to-back packets on one VC take one cycle more than their words,
       plus two for one-word packets, because the two-stage allocator makes
       the next connection ready a cycle later than the matcher's hand-over
       needs. See the missed targets.
   * - ``known-fail:source_stall``
     - A source stall on a multicast whose deleting branch is starved of
       credit delivers one branch cut with EEP where two are expected
       (cycle 1856 of seed 1).
   * - ``known-fail:release``
     - The same multicast source stall delivers one branch cut where two are
       expected (cycle 1299). The four release figures are printed before
       the failure.
   * - ``known-fail:sink_stall``
     - The spill counter of input <2,0> reads 0 after a sink-stall timeout
       that leaves its packet with no branch, where the specification counts
       one spilled packet (cycle 2728).
   * - ``known-fail:route_errors``
     - A packet to a live ``ROUTE`` entry whose parity bit is forced wrong
       is delivered on <5,2> where it must be spilled and counted as a
       routing error (cycle 459).
   * - ``known-fail:integrity_flush``
     - After a forced free-list integrity flush of port 2, six packets
       sent after the flush are still missing 50,000 cycles later.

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

Deliberate Test Faults
======================

The mutant table holds all 30 rows. The four rows in the matcher (M22,
M25, M27 and M30) are left out of ``make mutants`` while ``unit_xsch``
fails, because a mutant run needs a passing test to catch it.

Checks Not Yet in CI
====================

Coverage and ``make pnr`` are not run yet. The performance figures and
``make formal`` run outside ``make test`` because each takes minutes
(``make formal`` takes 18 min 25 s in one solver thread). The Verilator lint
of the build with the bound checkers is not part of ``make lint``, because it
takes several minutes more. The checkers are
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
