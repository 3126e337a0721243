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
       errors and spills are not counted.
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

In-band Engine and Scrubber
===========================

The in-band engine and the scrubber pass the cfg unit test, where the
engine's port 0 is driven by the testbench. No top-level test sends a
command packet through the switch or upsets a live entry yet.

The unit test checks the outcome of an APB write and in-band accesses to one
entry for every order the two can take, but it cannot place them in the same
cycle on purpose, so the case of an APB ``COMMIT`` meeting an in-band write
is not checked.

The engine receives a command packet with at most two credits outstanding
and sends one reply word every two cycles, so a 64-word packet takes a few
hundred cycles. No rate is specified for configuration traffic.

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
   * - ``known-fail:random_traffic``
     - Under random unicast with backpressure the matcher's checker reports
       a buffer word freed twice, and packets on header-deleting branches
       arrive with wrong bytes. The fault is in the matcher's rebasing of a
       match on the one before it.
   * - ``known-fail:logical_unicast``
     - The same checker fires on deleted packets of the first phase. When
       the run goes on past it, every packet arrives correctly.
   * - ``known-fail:link_down``
     - When ``link_up`` of an output port falls in mid-packet, its branch is
       not closed and the rest of the packet is sent as a new packet after
       the link returns. Closing branches on port down comes with the
       timeout and spill unit.
   * - ``known-fail:one_credit``
     - A deleted tail with its end marker past byte 0 needs two credits at
       once, which a codec that holds one credit per VC never gives, so the
       packet stalls. The second output word is to become a grant of its own
       that takes the next credit, as an owed EEP does.
   * - ``known-fail:rate_one_vc``
     - Back-to-back packets on one VC take at least three cycles each (one
       extra for a deleted packet), so one VC of packets shorter than about
       four words misses line rate (0.335 words per cycle for one-word
       packets). The hand-over to the next packet still costs slots.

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
