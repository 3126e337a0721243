.. ============================================================================
.. known_issues.rst : open issues, missing features and failing tests
.. ============================================================================

=========================
Grommet-RSW Known Issues
=========================

.. sectnum::

Features Not Yet Built
======================

The units below are specified in the interface specification and are not yet
in the RTL. Their top-level outputs are tied to the values listed, and the
registers they own read as stated.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Feature
     - State today
   * - Broadcast and time (``grm_bcst``)
     - ``bc_rx_ready``, ``bc_tx_valid``, ``bc_tx_msg``, ``time_value`` and
       ``time_strobe`` are driven low. ``bc_rx_valid``, ``bc_rx_msg`` and
       ``bc_tx_ready`` are ignored. BCAST, TIME_CHAN, BC_QUIET and BC_TX are
       stored. TIME_LO, TIME_HI, BABBLE and BC_RX read 0.
   * - Timeouts and spilling (``grm_tmo``)
     - TIMEOUT is stored and has no effect. No source-stall or sink-stall
       timer runs, so a stalled wormhole is never released, and routing
       errors and spills are not counted. The matcher drives both run
       conditions and takes sink closes and source aborts, but the abort
       input is tied to zero and the allocator does not take aborts yet, so
       no test drives a close or an abort through the whole switch.
   * - In-band configuration on port 0
     - Port 0 is held down, so a packet to path address 0 is not served.
   * - Table scrubbing
     - No scrubber runs. SCRUB_INFO reads 0 and ERROR bits 4 and 6 are
       never set.
   * - Multicast reservation
     - Reservations after MCAST_WAIT are in the connection allocator and
       occur in the matcher unit test, but no top-level test checks them.
       The allocator awards one reservation per cycle across all inputs,
       because the lookup result does not carry the VN, so the rule of one
       reservation per VN in round-robin order is not built and the
       two-pair starvation case of the design review may still occur.
   * - Spill completion
     - The connection allocator has no input that tells it a spilled
       packet has ended, so a connection whose branches were all closed
       cannot end. It comes with the timeout and spill unit.

Targets Not Yet Measured
========================

The throughput, isolation and release targets have no measuring test yet.

Failing Tests
=============

Each test below runs in ``make test`` and fails today. The runner counts it
as a known failure, and a known failure that passes fails the run, so the
list stays current.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``known-fail:rate_one_vc``
     - Back-to-back packets on one VC still take at least three cycles each,
       because the lookup of the next packet starts only when the head
       before it has left, so one VC of one-word and two-word packets misses
       line rate (0.335 words per cycle for one-word packets). On a deleting
       branch the held head takes a slot of its port, so deleted packets of
       23 and 31 bytes reach 0.751 and 0.801 words per cycle against 0.814.

Deliberate Test Faults
======================

The mutant table holds 18 of the 30 rows. The remaining rows are drawn
later from the connection allocator, the matcher and the units not yet
built, because those sources were still changing when the table was drawn.

Checks Not Yet in CI
====================

``make elab`` checks the whole design in Yosys for latches and
combinational loops. Undriven and multiply driven nets are found by the
Verilator lint (``UNDRIVEN`` and ``MULTIDRIVEN``), because Yosys's ``check``
pass did not finish within ten minutes on the full design.

Coverage, formal proofs and the throughput, isolation and release
measurements are not run yet. ``make synth`` has not been run on the full
design. The Verilator lint of the build with the bound checkers is not part
of ``make lint``, because it takes several minutes more. The checkers are
compiled with every simulation and checked there by slang.

``make lint test elab mutants`` takes about 25 minutes on eight cores, past
the aim of ten. The Verilator build of the whole switch takes about 6.5
minutes and each mutant rebuilds its unit testbench.

Area
====

The matcher elaborates to about 135,000 generic two-input gates and the
connection allocator to about 112,000 before synthesis, against an expected
150,000 cells for the whole block. Neither has been through synthesis or
timing, so the area and the depth of the allocator's group-adaptive path in
cycle 3 are open.
