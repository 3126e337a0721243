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
       timer runs, so a stalled wormhole is never released.
   * - In-band configuration on port 0
     - Port 0 is held down, so a packet to path address 0 is not served.
   * - Table scrubbing
     - No scrubber runs. SCRUB_INFO reads 0 and ERROR bits 4 and 6 are
       never set.
   * - Multicast reservation
     - One reservation per VN, awarded in round-robin order, is built in the
       connection allocator and checked in its unit test, including the
       commit case of DR-8 and five overlapping streams against the wait
       bound. No top-level test checks it yet.
   * - Spill completion
     - The connection allocator holds a VC's next connection until the
       input buffer reports the end of a spill on ``ibuf_conn_spilling``.
       The input buffer does not drive it yet, so ``grm_top`` ties it low
       and the next connection takes effect one cycle after the spill
       request, while words of the spilled packet may still wait in the
       window. The descriptor queue also ends a running spill at the first
       tail, so a second spill request of the same VC made during it (a cut
       packet followed by a failed lookup) is lost.
   * - Source-stall abort
     - ``tmo_conn_abort`` is tied low in ``grm_top`` until the timeout unit
       drives it. The allocator handles it and the unit test covers it.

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
   * - ``known-fail:one_credit``
     - A deleted tail with its end marker past byte 0 needs two credits at
       once, which a codec that holds one credit per VC never gives, so the
       packet stalls. The second output word is to become a grant of its own
       that takes the next credit, as an owed EEP does.
   * - ``known-fail:rate_one_vc``
     - Back-to-back packets on one VC take at least four cycles each, so one
       VC of packets shorter than four words misses line rate (0.251
       words per cycle for one-word packets). The allocator's grant and
       accept stages make the next connection ready one cycle later than
       the matcher's hand-over expects.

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

The matcher elaborates to about 135,000 generic two-input gates before
synthesis, against an expected 150,000 cells for the whole block. The
connection allocator, with its grant and accept stages, has not been
through synthesis or timing, so its area and its depth at the slow corner
are open.
