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
   * - Timeouts (``grm_tmo``)
     - The timers are built and unit tested, but the matcher does not drive
       their run conditions yet and nothing takes the source-stall aborts,
       so no timer runs in the switch and a stalled wormhole is never
       released. Routing errors are not counted. Spilled packets are
       counted by the input buffer.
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
   * - Open branches after an integrity flush
     - A flush empties the input buffer, and the EEP words that end the
       port's open packets are dropped with it. A packet whose head has
       already left on an output VC is therefore not ended there until the
       allocator and matcher close the flushed port's connections.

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

Missed Targets
=======
The performance targets below are missed by today's RTL. Each figure is
printed by the make target named, which fails while the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Target
     - Make target
     - Measured
   * - Throughput, 99 % of the offered load on every output
     - ``make throughput``
     - The inputs are accepted at 95.4 % to 97.8 % of line rate, so the
       worst output delivers 96.0 % of its offered load. Every accepted
       packet arrives, with no credit error and nothing spilled.
   * - Smallest packet at line rate, 24 bytes
     - ``make min_packet``
     - Sizes whose end marker falls in bytes 4 to 7 of the last word hold
       line rate from 20 bytes. Sizes whose end marker falls in bytes 0 to
       3 stay below it up to 64 bytes (95.5 % of line rate at 24 bytes,
       98.1 % at 64 bytes), and sizes of 16 to 19 bytes reach 83.3 %.
   * - One VC at line rate
     - ``make rate``
     - Packets of one word reach 0.335 words per cycle and packets of two
       words 0.668, against 0.814 or more. Deleted packets of 23 and 31
       bytes reach 0.751 and 0.801 words per cycle.

The release target has no measuring test yet.
=======
Targets Not Yet Measured or Missed
==================================

The throughput and isolation targets have no measuring test yet. The release
target is measured by ``make release`` and is missed, because no timer runs,
so none of the four stalled wormholes it builds is released.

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
     - On all three seeds the matcher's checker reports a buffer word freed
       twice within about 1,200 cycles of random unicast with backpressure,
       and packets on header-deleting branches arrive with wrong bytes. The
       fault is in the matcher's rebasing of a match on the one before it.
   * - ``known-fail:logical_unicast``
     - The same checker fires on deleted packets of the first phase. When
       the run goes on past it, every packet arrives correctly.
   * - ``known-fail:mixed_traffic``
     - On seeds 2 and 3 the same checker fires as in ``random_traffic``. On
       seed 1 port 1 drives ``tx_valid`` in the second cycle after its
       ``link_up`` falls in mid-traffic, while the port is down.
   * - ``known-fail:multicast_group:3``
     - An address-only packet to path address 5 on <8,6>, empty after
       deletion, leaves output VC <5,6> after the multicast that follows it
       on the same input VC, so the order of one input VC on one output VC
       is broken.
   * - ``known-fail:spill_back_to_back``
     - A packet to an unprogrammed logical address between two delivered
       packets of one input VC makes the matcher's checker report a buffer
       word freed twice about 45 cycles into the run, before the spilled
       packet is discarded.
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
   * - ``known-fail:bcst_forward``
     - Broadcast is not built, so ``bc_rx_ready`` stays low and no message
       offered by a link port is taken.
   * - ``known-fail:bcst_babble``
     - Broadcast is not built, so no message offered by a link port is
       taken.
   * - ``known-fail:bcst_buffer``
     - Broadcast is not built, so no message offered by a link port is
       taken.
   * - ``known-fail:bcst_port0_time``
     - Broadcast is not built, so a message sent through ``BC_TX`` reaches
       no port.
   * - ``known-fail:stat_errors``
     - A packet spilled at its lookup for an invalid path address, followed
       by a good packet on the same input VC, makes the matcher's checker
       report a buffer word freed twice, so the run stops before the
       counters are read. Routing errors and spills are not counted either
       before the timeout and spill unit is built.
   * - ``known-fail:inband_tables``
     - Port 0 is held down, so no in-band engine serves the command packet
       and its reply never arrives.
   * - ``known-fail:inband_errors``
     - Port 0 is held down, so a refused command packet sets neither
       ``ERROR.INBAND`` nor the in-band counter.
   * - ``known-fail:inband_contention``
     - Port 0 is held down, so the in-band commits and writes are never
       executed and their replies never arrive.
   * - ``known-fail:scrub_restore``
     - No scrubber runs, so an upset live entry is never found and
       ``ERROR.SCRUB`` stays clear.
   * - ``known-fail:scrub_invalidate``
     - No scrubber runs, so an upset live entry is never found and
       ``ERROR.SCRUB`` stays clear.
   * - ``known-fail:source_stall``
     - No source-stall timer runs, so a packet whose source stops is never
       closed with EEP and its output VCs stay owned.
   * - ``known-fail:sink_stall``
     - No sink-stall timer runs, so a branch without credit keeps its
       output VC and the next packet of its input VC never leaves.
   * - ``known-fail:owed_eep``
     - No sink-stall timer runs, so the stalled packet is delivered whole
       once credits return, where it must be cut by an owed EEP ahead of the
       waiting packet.
   * - ``known-fail:release``
     - No timer runs, so none of the four stalls is released.
   * - ``known-fail:route_errors``
     - Routing errors and spills are not counted, so their counters read 0
       and the route and spill interrupts stay clear. A live ``ROUTE`` entry
       whose parity bit is forced wrong is still used by the lookup, and the
       packet is delivered where it must be spilled.
   * - ``known-fail:link_state``
     - When ``link_up`` of an output port falls in mid-packet, its branch is
       not closed and the rest of the packet is sent as a new packet after
       the link returns, as in ``link_down``.
   * - ``known-fail:port_disable``
     - A disable committed in mid-packet loses the word received in the
       last cycle in which ``port_ready`` was high, so the packet closed with
       EEP is one word short. On the output side the branch is not closed,
       as in ``link_down``.
   * - ``known-fail:integrity_flush``
     - During the flush the matcher's checker reports a word granted without
       the credits it needs. Branches to the flushed port are not closed,
       and wormholes from it stay open, so the next packets of its input VCs
       are joined onto the packets cut by the flush.

Deliberate Test Faults
======================

The mutant table holds 20 of the 30 rows. The remaining rows are drawn
later from the connection allocator, the matcher and the units not yet
built, because those sources were still changing when the table was drawn.

Checks Not Yet in CI
====================

``make elab`` checks the whole design in Yosys for latches and
combinational loops. Undriven and multiply driven nets are found by the
Verilator lint (``UNDRIVEN`` and ``MULTIDRIVEN``), because Yosys's ``check``
pass did not finish within ten minutes on the full design.

Coverage, formal proofs and the throughput and isolation measurements are
not run yet. ``make synth`` has not been run on the full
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

The stall timers (``grm_tmo``) were synthesized alone with Yosys and ABC
onto the typical-corner SG13G2 library. The 160 timers and their port
arbiters take 23,781 cells, of which 3,900 are flip-flops, and
0.37 mm2 of cell area, about 149 cells per timer. Each timer holds a 20-bit
count of its run cycles and compares it with its port's live limit, so a
limit committed during a stall applies at once. A down-counter loaded from
the limit needs no comparator but would apply a new limit only from the
next stall.
