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
   * - Spill count of a discarded second word
     - Each input VC numbers its packets modulo eight in the order their
       tails leave the window, and an output that holds a second word
       follows its packet's age at the input. Once the packet's mark is
       dropped, five packets later, the first output to discard a second
       word of it counts the packet, and the input buffer returns that
       report to every output in the same cycle, so the other branches stay
       quiet. A packet eight numbers newer that discards a second word late
       as well is taken for the older one. If an older packet still holds a
       second word at another output by then, which needs that output VC to
       wait for a credit while 13 or more later packets of its input VC
       leave, its own discard is not counted. No test produces this.
   * - Spill count of a word dropped with its port
     - A slot that the matcher committed while its output port was up is
       dropped at the transmit port if the port falls before the slot
       leaves. A tail dropped so belongs to a packet that the input buffer
       has already released, so the packet is not counted as spilled
       unless it loses another word. This was found by reading the RTL and
       no test checks it, because the model does not count the losses of a
       link in random traffic.
   * - Lookups of one VC
     - A VC raises no lookup in the two cycles after an acknowledge, nor
       while the allocator holds one of its results waiting for output VCs,
       because a commit or a refused result hands that result back for a new
       lookup and the results of one VC must arrive in packet order. One VC
       is therefore looked up at most once every three cycles, and its next
       packet is looked up only once the packet ahead has its output VCs.
       This limits back-to-back packets of one to three words on one VC
       (see the missed targets).
   * - Heads of a long backlog
     - Each input VC holds the address bytes of its seven oldest packets
       for their lookups. A head written while all seven are taken gets its
       place blank once one frees, and the blank is filled only when the
       head reaches the VC's descriptor queue, two or three words before it
       is granted, so that packet's lookup can come late and cost about two
       slots. Only a VC with more than seven packets buffered meets this.
       The claim logic takes 46 Yosys generic levels into the lookup
       request flop (``grm_ibuf_descq`` alone, ``synth -flatten -noabc``),
       where the three claims before it took 41. Neither has been mapped
       by ABC.
   * - Cuts on a busy port
     - A sink-stall close or a port going down cancels every grant that the
       matcher has in flight on that output port, of any input VC, and every
       later grant of each VC so hit. The cancelled words are granted again
       from the committed state, so nothing is lost, but each such event
       costs the port up to three slots.
   * - Timing of the rebuilt matcher and allocator
     - Neither unit has been mapped by ABC on this release. By Yosys
       generic levels (the unit flattened, ``synth -noabc``, longest path to
       a flop or an output), the matcher's second iteration and read launch
       take 35 levels and its commit 34, but its first stage, the requests
       and iteration 1, takes 48 (20 for the requests, 28 for the
       iteration), against about 35 for one cycle at 96 MHz. The
       allocator's longest path is 36 levels, through the hand-over test
       into ``req_q`` (41 before this release), measured before a last
       reordering of the hand-over and acceptance terms that was not
       measured again. See Synthesis and Timing.
   * - In-band engine rate
     - The engine receives a command packet with at most two credits
       outstanding and sends one reply word every two cycles, so a 64-word
       packet takes a few hundred cycles. No rate is specified for
       configuration traffic.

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
   * - ``known-fail:rate_one_vc``
     - Back-to-back packets on one VC of one, two and three words sustain
       0.335, 0.668 and 0.668 words per cycle on seed 1, and deleted packets
       whose tail ends past byte 0 lose more (0.287 words per cycle for
       15-byte packets), because the second output word of each tail is
       paid through the whole matcher pipeline before the next packet's
       head may use the output VC. From four words on, packets without
       such a tail reach one word per cycle. See the missed targets.
   * - ``known-fail:mixed_all_vns:5``
     - In phase 5 the scoreboard still expects an address-only packet
       (1 byte + EOP), packet 25 of <7,0>, on a group-adaptive route to
       <1,0> or <9,6> when the phase ends 300,000 cycles later (cycle
       314,373). A run with ``+send_trace`` and ``+rx_trace`` shows that
       the switch sends it: the codec of <7,0> sends it in cycle 13,738, and
       a word holding only EOP at byte 0, as a deleting branch delivers it,
       leaves on <9,6> in cycle 13,757. That word is not given to packet 25.
       The model gives equal words to the first optional or group-adaptive
       entry that matches them in input order. A debug print in the model
       showed such a match on <9,6> for an address-only packet of <4,1>
       whose branch to port 9 was optional because of a link event, so that
       entry is suspected to have taken the word. That it is the word of
       cycle 13,757 has not been confirmed. The RTL of this release fails
       the same way. The other seeds run are given in the verification plan
       (section Extra Seeds).
   * - ``known-fail:fault_mix:9``
     - In round 0 two in-band commands of one VN, queued at the same time
       from two link ports, leave port 0 on VC 1, and their replies reach
       <4,1> in the opposite order to the model's (cycle 1,120). The order
       of packets from two input VCs on one output VC is free, so the
       engine may execute the commands in either order, but the testbench
       enters each predicted reply into the model when the command is
       queued. The testbench is suspected, which has not been confirmed
       with a trace. The other seeds run are given in the verification
       plan (section Extra Seeds).
   * - ``known-fail:pipe_stress:11``
     - Every delivery and every counter matches the model in all eight
       rounds, but the random source and sink limits of this seed never
       expire, so the test's own check that some branch was cut by a timer
       fails. No fault of the switch is seen. The stimulus does not force a
       cut in every seed.

Cover Points Never Hit
======================

The cover points below are in their bound checkers and are never hit by the
tests of ``make test``, and ``make coverage`` counts them as known. A listed
point that is hit fails the run, so the list stays current.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``known-uncovered:c_close_with_tail``
     - A sink-stall close in the cycle the matcher commits the tail of the
       same output VC. The sink run stops in the cycle a credit arrives, and
       a tail needs a credit, so the close can meet a tail only when both
       the credit and the timer's expiry fall in the two cycles between the
       tail's request and its commit. No test times them so.
   * - ``known-uncovered:c_close_after_tail``
     - A sink-stall close in the cycle after a tail's grant leaves the
       matcher. It was hit 3 times before the sink run stopped on an
       arriving credit, and with the matcher's pipeline no test hits it.
   * - ``known-uncovered:c_second_iteration_port0``
     - A word granted to output port 0 by the second matcher iteration.
       Port 0 receives only in-band command packets, with at most two
       credits outstanding, and no test contends for it so that its output
       is left to iteration 2. The matcher's unit test does not hit it on
       seed 1.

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
     - 89.31 % on the worst output with the pipelined matcher of this
       release, 94.86 % with the matcher before it, 96.0 % before the
       request, grant and accept rework
     - ``make throughput``
   * - Isolation, one VN stalled at one sink
     - every other VN changes by less than 1 %
     - 6.12 % with the pipelined matcher (VN 4, which gains words while
       VN 0 is stalled), 2.78 % with the matcher before it, 0.84 % before
       the matcher and allocator rework
     - ``make isolation``
   * - One VC of back-to-back 16-byte packets
     - line rate, 0.977 words per cycle
     - 0.668 (0.753 with the matcher before it)
     - ``make rate``
   * - One VC of back-to-back 24-byte packets
     - line rate, 0.930 words per cycle
     - 1.000, met (0.668 with the matcher before it)
     - ``make rate``
   * - One VC of back-to-back one-word packets
     - line rate, 0.814 words per cycle
     - 0.335 (0.251 with the matcher before it)
     - ``make rate``
   * - Smallest packet at line rate on all eight link ports
     - 24 bytes
     - none from 16 to 64 bytes on seed 1, as with the matcher before it.
       Sizes of 20 to 23 bytes hold line rate, 16 bytes reaches 83.07 % and
       24 to 27 bytes 95.45 %, 64 bytes 98.06 %.
     - ``make min_packet``

The figures of the pipelined matcher were taken on seed 1 only. The
matcher's unit test uses every slot of eight inputs sending to eight
outputs with a backlog on one VC each, so the loss arises where many VCs of
an input compete. An input accepts one VC per slot, and a VC whose request
is left for iteration 2 makes no request in the next match, so under
contention a VC loses up to two slots where the matcher before it lost one.
In the breakdown of ``make throughput`` on seed 1 with the pipelined
matcher, inputs read no word in 26 to 29 % of cycles while holding words,
and in 74 to 80 % of those cycles the monitor finds a VC with a connection
and a word whose output is free, the case that the matcher's rules decide.
The lookups of one VC are spaced by three cycles and wait while a result of
the VC waits for its output VCs (see the open design gaps), which limits
back-to-back packets of one to three words on one VC.

With the pool count of the input buffer taking freed words back at once
instead of two cycles late, ``make throughput`` gave 89.32 % on the worst
output and ``make isolation`` 8.63 % on seed 1, so that change was taken
back. Pool credits are now given only to connected VCs, and neither
``make throughput`` nor ``make isolation`` has been run on that rule, so the
figures above were taken with the share limit alone. A VC's next lookup
cannot usefully come sooner than it does, because the allocator takes a result of that VC only
from the cycle after it promotes the VC's waiting request, and an earlier
result would be refused and looked up again. The one-VC rates need the
allocator to take a result in the cycle of the promotion and to hold a
second waiting request per VC.

The breakdown below was measured on the RTL before the matcher was rebuilt.

Breakdown of the Lost Load
--------------------------

The testbench monitor ``grm_perf_mon`` is bound to ``grm_top`` and prints
lines headed ``BREAKDOWN`` after the figures of the throughput, isolation,
packet-size and one-VC rate tests. The make targets pass only their figure
lines, so the breakdown is read from the full output of the same run. The
monitor takes the connections, next connections, window heads, read grants
and output slots from the nets of ``grm_top``. The allocator's waiting
requests and the input buffer's word counts, held counts, pool room and
share limit are read below the top level, all in one section of the
monitor. The codec models tell which VCs hold a packet and a credit.

An input is blocked in a cycle when its codec holds a packet but no VC
holds both a packet and a credit, and the cycle is lost when the codec's
pacing allowance is full as well. In ``make throughput`` the lost cycles of
each input match the shortfall of its accepted rate to within 0.1 % of line
rate, so they account for the whole shortfall. In a blocked cycle each VC of
the input is put in one of the states below, and its buffered words and its
pool words (held words and outstanding credits past the 16-word quota) are
added to that state. A cycle in which the input reads no word while it holds
words is charged to the first of matcher, no output credit, output busy,
window empty, allocation, output VC held, lookup and no word that one of its
VCs is in.

The states of an input VC are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Input VC in the cycle
   * - sent
     - A word of the VC is read.
   * - input busy
     - The VC has a connection and a word in its window, and the input
       reads a word of another VC.
   * - output busy
     - The VC has a connection and a word in its window, the input reads
       nothing, and the output's slot goes to another input.
   * - no output credit
     - As output busy, but the codec of the output has given the output VC
       no credit.
   * - matcher
     - As output busy, but the output's slot is idle and a credit is given.
   * - window empty
     - The VC has a connection and buffered words, none of them in its
       window.
   * - connected empty
     - The VC has a connection and no buffered word.
   * - output VC held
     - A head waits in the window for an output VC that another input VC
       holds as its current or next connection.
   * - allocation
     - A head waits with its output VC free, or with its next connection not
       yet taken up.
   * - lookup
     - A head waits with no request in the allocator.
   * - no word
     - The VC has no connection and no word in its window.

The figures of ``make throughput`` are given in the following table. Shares
of words and pool words are taken over the blocked cycles of all eight
inputs, and VC counts are per input and blocked cycle.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Seed 1
     - Seed 2
   * - Worst output
     - 94.86 %
     - 95.56 %
   * - Blocked cycles, mean and range of the inputs
     - 6.2 % (4.0 to 9.6 %)
     - 5.7 % (4.0 to 8.7 %)
   * - Lost cycles, mean and range of the inputs
     - 4.7 % (2.9 to 7.4 %)
     - 4.2 % (2.9 to 6.8 %)
   * - Blocked cycles with the pool exhausted
     - 80.4 %
     - 78.0 %
   * - Words buffered in a blocked cycle
     - 501.5 of 512
     - 501.5 of 512
   * - VCs in output VC held, and their share of words and pool words
     - 5.78, 82.5 %, 85.7 %
     - 5.69, 80.8 %, 83.8 %
   * - VCs with a connection, and their share of words
     - 2.20, 17.1 %
     - 2.29, 19.0 %
   * - VCs at the share limit
     - 1.27
     - 1.26
   * - Cycles in which the input reads a word
     - 77.8 %
     - 78.1 %
   * - Read-idle cycles charged to output busy, matcher, output VC held and
       window empty
     - 88.2 %, 4.6 %, 4.5 %, 2.5 %
     - 88.6 %, 4.6 %, 4.3 %, 2.4 %

The figures of ``make isolation`` on seed 1 are given in the following
table for the phase with every VN free and the phase with VN 0 stalled at
port 1.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Free
     - VN 0 stalled
   * - Blocked cycles
     - 11.4 %
     - 22.6 %
   * - Blocked cycles with the pool exhausted
     - 66.6 %
     - 79.0 %
   * - Share of words in output VC held
     - 66.3 %
     - 76.2 %
   * - Share of pool words in output VC held and in no word
     - 40.7 %, 40.8 %
     - 39.1 %, 49.9 %
   * - Cycles in which the input reads a word
     - 73.0 %
     - 64.2 %
   * - Read-idle cycles charged to output busy, output VC held and no
       output credit
     - 83.0 %, 10.4 %, 0 %
     - 56.5 %, 25.8 %, 12.4 %
   * - Cycles in which a codec VC of VN 1 to 7 holds a packet and no credit
     - 19.2 to 32.5 % (VN 4 28.2 %)
     - 11.1 to 16.1 % (VN 4 12.2 %)
   * - Words delivered per VN 1 to 7 in the window
     - 71,638 (VN 4) to 73,817
     - 73,101 to 73,627

The 2.78 % of VN 4 is a shortfall of the free phase, not a loss caused by
the stalled VN. At 90 % load the free phase is blocked in 11.4 % of cycles,
and the VN whose VCs are furthest behind at the end of the window delivers
up to 3 % fewer words than the others. With VN 0 stalled its words no longer
take output slots, the other VNs wait less for credit, and their words
delivered lie within 0.8 % of each other. The pool words counted under no word are
outstanding credits of VCs with nothing buffered, because the input buffer
issues pool credits to every VC below its share limit whether its codec has
a packet or not.

The figures of ``make rate`` on seed 1 show one pattern at every size. All
read-idle cycles of the measured VC are charged to lookup and allocation,
about half to each from 8 to 63 bytes, so the next head waits in the window
for its lookup result and then for the allocator. A one-word packet waits
two cycles for its lookup and one for the allocator. In the blocked cycles the
seven idle VCs of port 1 hold the whole pool as outstanding credits, and
the measured VC is left with its 16-word quota.

The figures of ``make min_packet`` on seed 1 are given in the following
table, summed over the eight inputs. The reads and charges of the last two
rows are taken at 28, 29, 36, 44, 52, 60 and 63 bytes and at 32, 40, 48, 56
and 64 bytes. A size whose end marker falls in bytes 4 to 7 of the tail word
is read at its line rate of 0.814 words per cycle, and the others need more
words per cycle than the inputs read.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 16 36

   * - Size (bytes)
     - Worst input
     - Blocked cycles
     - Reads per cycle
     - Read-idle cycles charged to lookup, allocation and window empty
   * - 16 to 19
     - 83.2 %
     - 11.5 to 11.7 %
     - 0.750
     - 84 to 85 %, 12 %, 0 %
   * - 20 to 23
     - 100 %
     - 0 %
     - 0.750
     - 87.5 %, 12.5 %, 0 %
   * - 24 to 27
     - 95.45 %
     - 0 %
     - 0.888
     - 74 to 75 %, 14 %, 11 to 12 %
   * - 28 to 63, 4 to 7 past a multiple of 8
     - 100 %
     - 0 %
     - 0.813 to 0.815
     - 73 to 77 %, 7 to 9 %, 15 to 18 %
   * - 32 to 64, 0 to 3 past a multiple of 8
     - 96.41 to 98.06 %
     - 0 %
     - 0.844 to 0.872
     - 70 to 77 %, 8 to 10 %, 15 to 20 %

Up to 23 bytes a packet has three words, and every input reads exactly one
packet in four cycles. Eight inputs then need two lookups per cycle, the
rate of ``grm_hdr``, and 84 to 88 % of the read-idle cycles wait for a
lookup. From 20 to 23 bytes the line rate needs 0.814 words per cycle, so
the inputs fall behind by 0.064 words per cycle, but the 6,000 cycles of one
size fill no more than 384 of the 512 words and the size passes. A window
longer than about 8,000 cycles would fill the buffer and fail it. From 24 to
27 bytes the codecs never lack a credited packet in the window, yet the
worst input is at 95.45 %, which is the ratio of the measured read rate to
the line rate of 0.930 words per cycle. Unlike in ``make throughput``, the
lost cycles here do not account for the shortfall (11.0 % lost against
16.8 % short at 16 bytes, and none against 4.55 % at 24 bytes). How the read rate
holds the codecs back without a blocked cycle is not yet explained, so the
monitor's test of a blocked cycle is to be checked against the codec model
on this test.

The figures point at the levers below, in the order of the load they can
recover.

* In ``make throughput`` the inputs read a word in 77.8 % of cycles, which
  is about the 95.4 % accepted on average, and 88 % of the read-idle cycles
  had a connected word whose output slot went to another input. A better
  match or more connected VCs per input recovers them, so the matcher's
  grant and accept priorities and its two iterations are the largest lever
  for throughput. The earlier count on the RTL before the allocator was
  rebuilt found a maximum matching 17 % larger.
* Each input has only 2.2 VCs with a connection in a blocked cycle, and
  5.8 of its VCs wait for an output VC that another input holds, which
  leaves the matcher little choice. The monitor does not yet tell whether
  the holder sends on that output VC or keeps it as a next connection
  behind an open packet. A next connection is granted once its lookup result
  has arrived and its output VC is free, so it can hold that output VC idle
  for the rest of a current packet of up to 2,048 bytes. That split is the
  next measurement.
* For ``make rate`` and ``make min_packet`` the allocator's hand-over
  between packets and the lookup are the whole loss. Starting the next
  lookup when its head is written instead of when the current head leaves
  the buffer, and passing the output VC in the cycle the result arrives,
  would remove the lookup and allocation cycles. At 16 to 23 bytes the two
  lookups per cycle of ``grm_hdr`` are a hard limit as well.
* The pool is exhausted in 80 % of the blocked cycles of ``make
  throughput``, and VCs waiting for an output VC hold 86 % of it. The
  connected VCs still hold about 40 words each in those cycles, so giving
  them more of the pool would not raise the read rate. The share limit's
  reset value of 112 is reached by only 1.3 VCs per input, and lowering it
  would move words between VCs but add no match by itself.
* Outstanding pool credits of VCs with nothing buffered hold 41 to 50 % of
  the pool in ``make isolation`` and all of it in ``make rate``. Issuing
  pool credits only to VCs with buffered words or a packet under way would
  keep the pool for VCs with traffic.
* The descriptor window and the chase rate account for 2.5 % of the
  read-idle cycles of ``make throughput`` and 11 to 16 % of those of
  ``make min_packet`` from 24 bytes on. They matter once the lookup and the
  hand-over are fixed.

Synthesis and Timing
====================

``make synth`` times every netlist twice, as synthesized and after ABC's
buffers are removed and ``repair_design -pre_placement`` has buffered it
with the 1k wire-load model of the library and no placement, and the target
is judged on the second figure. The units timed this way on main at commit
eb9ae82 (``grm_xbar``, ``grm_rxp``, ``grm_txp``, ``grm_tmo`` and
``grm_bcst``) meet setup and hold at both corners after buffering.
``grm_stat`` meets setup
(2.345 ns at the slow corner) and fails hold by 0.342 ns at the fast corner
and 0.769 ns at the slow corner, at the data input of its SRAM macro, which
a flop drives directly. That is the hold case of the macros described
below, to be repaired after clock tree synthesis. The figures are given in
the README under "Synthesis and timing". The open points of the buffered
timing are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Point
     - State
   * - Full block
     - Not yet timed with buffering. A full ``make synth`` of commit ed4318e
       (the RTL at the start of this release, with the pipelined matcher)
       reached its timing as synthesized after 2 h 22 min on shared cores,
       with 1,972,062 cells (841,692 of them ABC buffers), 24.92
       mm\ :sup:`2`, and a worst setup slack of -44.036 ns at the slow
       corner and -9.119 ns at the fast corner (-113.778 ns and -47.845 ns
       at commit eb9ae82). Every unit's worst path starts at the
       ``rxp_port_up`` flop of one port, which drives thousands of loads
       unbuffered: -44.036 ns in ``grm_xsch``, -36.704 ns in ``grm_conn``,
       -33.440 ns in ``grm_ibuf``, -29.927 ns in ``grm_cfg``, -19.795 ns
       at the output ports, -19.387 ns in ``grm_txp``, -18.098 ns in
       ``grm_bcst`` and -17.280 ns in ``grm_rxp``. ``grm_hdr``
       (+1.409 ns), ``grm_stat``, ``grm_tmo`` and ``grm_xbar`` meet setup
       as synthesized. Its buffered timing was still running when this
       release was made. Each unit now takes ``port_up`` from a flop of its
       own in ``grm_rxp``, and the block has not been synthesized since. A
       full ``make synth`` of commit e5f4a9d was stopped after 28 min,
       during the mapping of ``grm_conn`` and ``grm_xsch``, with no unit
       finished.
   * - Hold at the SRAM inputs
     - Flops drive SRAM inputs directly, and before clock tree synthesis
       the macros need more hold than these paths have. ``make synth``
       lists them apart and leaves them to the hold repair of the layout
       flow. For ``grm_ibuf`` after buffering, 218 inputs fail hold at the
       slow corner and 231 at the fast corner, worst
       ``g_bank[0].u_ram.g_256x80.u_low/A_DIN[0]`` at -0.357 ns (slow) and
       -0.186 ns (fast). ``make pnr`` checks them again after layout, and
       the layout of ``grm_ibuf`` has not finished.
   * - Layout
     - ``grm_rxp`` passes ``make pnr``. ``grm_ibuf`` fails global routing
       (GRT-0116) with an overflow of 3,514 at 17 % average use, most of it
       on Metal2 and Metal4, so the congestion is local, probably at the
       pin edges of its five macros. It had -0.06 ns of setup slack after
       clock tree synthesis, from the link RAM output to
       ``u_lists.g_vc[7].u_descq.count[1]``. It was run once, and a wider
       macro halo or a lower placement density are the next settings to
       try. ``grm_txp`` was stopped in synthesis and ``grm_xbar`` was not
       started. The runs shared eight cores with other builds.
   * - Gate-level unit test
     - ``make gates`` fails in its unit test. The ``grm_ibuf`` netlist
       leaves reset from X in Icarus with every control output known
       (``gates_reset`` passes), but in the unit test in Verilator with the
       kit's cell models, seed 1, VC 0 is credited beyond its space one
       cycle after the reset phase (cycle 399, 63 words held with 376 pool
       words in use). The same failure comes with every port delayed by
       1 ns, so it is not a race of the testbench against the cells. The
       cause has not been found, and Verilator's handling of the kit's
       sequential primitives is not yet ruled out.
   * - Other status bits of high fanout
     - Only ``port_up`` has copies per unit. The commit count
       (``cfg_commit_cnt``), the flush of each port (``ibuf_rxp_flush``) and
       the timer closes and aborts reach the 80 input VCs of the allocator,
       but their loads were not counted on a netlist, and they come from
       one flop each.
   * - Buffering run time
     - ``repair_design -pre_placement`` updates the delays after each net it
       buffers, so its run time grows faster than the cell count. It took
       7 s for ``grm_rxp`` (2,559 cells), 28 s for ``grm_xbar`` (14,295
       cells), 198 s for ``grm_bcst`` (18,450 cells), 638 s for ``grm_tmo``
       (47,791 cells) and 1,285 s for ``grm_stat`` (48,355 cells) on shared
       cores. At
       this rate the block, with 1.7 million cells, would take many hours.
       Buffering the ports first (``buffer_ports``) did not shorten the
       ``grm_tmo`` run. Without ``-pre_placement``, ``repair_design`` left a
       net of 148 loads unbuffered in ``grm_xbar``.
   * - Units with many inputs
     - OpenSTA gives every input delay a path tag of its own, and a unit
       timed alone with about 10,000 input bits was very slow. The first
       worst-slack search of ``grm_hdr`` (10,716 port bits) did not finish
       in 10 min with OpenROAD nor in 5 min with OpenSTA 3.1.0, and took
       18.5 s with the input delays left out. A run of the timing script on
       ``grm_hdr`` was stopped after 21 min of processor time, in the
       capacitance check of the driven inputs. ``make synth SYN_TOP=grm_hdr``
       therefore runs for a long time, and the same is expected of
       ``grm_xsch`` (11,952 input bits), which was not tried. The inputs of the block come to
       about 1,600 bits.

The earlier full runs, timed before the buffered figure was added, are
described below.

``make synth`` maps and times the full block, and it failed because the
slack was negative at both corners. It was run twice. The first run, on the
RTL of the previous release, found loops over every table entry in the
shadow read and the scrubber of ``grm_cfg`` (-65.1 ns) and the paths listed
below. The second run, on the RTL at the start of this release (with the
table loops replaced by direct indexes), took 2 h 15 min on eight shared
cores, of which ABC's mapping of ``grm_conn`` took 2 h 8 min. Its figures
per unit are given in the README under "Synthesis and timing". The full
block has not been synthesized on the RTL of this release.

The paths below fail setup at the slow corner in the second run. Each is the
worst path of its unit, and the levels count the logic cells and the
buffers that ABC inserted on the way.

.. list-table::
   :header-rows: 1
   :widths: 10 30 10 12 38

   * - Unit
     - Start and end point
     - Slack (ns)
     - Levels, logic and buffers
     - RTL statement and state in this release
   * - ``grm_cfg``
     - ``penable`` to ``u_tables.cfg_bcast[324]``
     - -137.087
     - 22 and 1
     - The APB access decode of ``grm_cfg.sv`` drives nets of 547, 1,460
       and 4,820 loads that synthesis leaves unbuffered, and those three nets
       carry 116 ns of the delay. The decode of the next access, the entry
       strobes per table entry, the write data per table and the commit
       loads per group now come from flip-flops, and
       ``make synth SYN_TOP=grm_cfg`` on this release gives +0.291 ns at the
       slow corner and +3.214 ns at the fast corner as synthesized, from
       ``route_index_q[48]`` to ``prdata[2]`` over 14 levels (-113.8 ns
       before). The figure after buffering was not obtained, because
       ``repair_design`` on the 322,138 cells had not finished after
       1 h 53 min on shared cores.
   * - Output ports
     - ``penable`` to ``pslverr``
     - -73.832
     - 16 and 1
     - The same access decode, on the way to the APB response. The
       response now reads registered selects (see ``grm_cfg``).
   * - ``grm_bcst``
     - ``penable`` to ``u_bcst/arb_prio_q[9]``
     - -72.590
     - 24 and 2
     - The same decode, through the combinational ``BABBLE`` clear, which
       leaves ``grm_cfg`` from a flip-flop in this release.
   * - ``grm_stat``
     - ``penable`` to ``u_stat/access_index_q[3]``
     - -72.522
     - 20 and 5
     - The same decode, through the combinational counter request, which
       leaves ``grm_cfg`` from a flip-flop in this release.
       ``make synth SYN_TOP=grm_stat`` now meets setup (+3.387 ns).
   * - ``grm_conn``
     - ``g_port[5].u_rxp/rxp_port_up`` to ``u_conn/conn_xsch_conn[1039]``
     - -24.305
     - 74 and 97
     - ``grm_xsch.sv`` drives ``xsch_conn_done_s5`` and
       ``xsch_conn_release_s5`` in an ``always_comb`` from the second matcher
       iteration, and the allocator's connection update follows them. In
       this release the matcher drives done and release from flip-flops set
       at its commit, so this path is gone. The allocator's own longest path
       was 41 Yosys generic levels (``owner_q`` through the acceptance back
       into ``owner_q``). The grant register now holds only grants whose
       output VC is still open, a commit is seen by the lowest bit of the
       commit count with a copy per port, and the longest path is 36 levels.
       ``make synth SYN_TOP=grm_conn`` was stopped in ABC's mapping after
       50 min on shared cores, so no slack was obtained.
   * - ``grm_ibuf``
     - ``g_port[3].u_rxp/rxp_port_up`` to
       ``g_port[3].u_ibuf/ibuf_xsch_bank_veto[1]``
     - -23.946
     - 95 and 104
     - The same combinational outputs of ``grm_xsch``
       (``xsch_ibuf_rd_s5``), taken by the read logic of the input buffer.
       In this release the launched read reaches only the SRAM pins and the
       write bank's multiplexer, and ``make synth SYN_TOP=grm_ibuf`` on the
       rebuilt buffer meets setup at the slow corner as synthesized
       (+0.615 ns, from the link RAM output through the link check into a
       window count, 14 levels). The launched read reaches the SRAM write
       enable 1.47 ns after it arrives. Not timed after buffering.
   * - ``grm_xsch``
     - ``g_port[5].u_rxp/rxp_port_up`` to
       ``u_xsch/g_credit[4].u_credit.credit_q[29]``
     - -20.433
     - 74 and 91
     - The look-ahead requests, the two matcher iterations and the final
       stage of ``grm_xsch.sv`` in one cycle, ending in the credit counters.
       A version that registers the matcher's read, done, release and
       credit charge and fills a third window entry brought the unit's
       longest generic path from 170 to 135 levels, but it failed the input
       buffer's unit test on its stream rate (808 to 817 grants per 1,000
       cycles where 850 are required) and was not run at the top level.
       This release rebuilds the matcher as a pipeline in which every stage
       starts from flip-flops: requests and iteration 1 in one cycle,
       iteration 2 and the read launch in the next, the commit in the third.
       ``make synth SYN_TOP=grm_xsch`` on the rebuilt matcher was still in
       ABC's mapping after two hours on shared cores and gave no slack. By
       Yosys generic levels its stages take 48 (requests and iteration 1),
       35 (iteration 2 and the read launch) and 34 (the commit), down from
       69, 58 and 176 (the owed-EEP count) after trees replaced the chained
       gathers, the commit and iteration 2 selects became one-hot and the
       credit flags were selected from counts prepared a cycle ahead. The
       first stage is still over the budget of about 35 levels.

Every hold violation is at an input of an SRAM macro (address, data and
enables), -0.349 ns at the fast corner and -0.789 ns at the slow corner. A
flop drives each of these pins directly, and the macros need 0.36 ns of
hold at the fast corner. The flow's hold repair after clock tree synthesis
inserts the delay, so the RTL is not changed for them. No standard-cell
endpoint fails hold.

ABC inserted 728,568 buffers, 42 % of the cells, many of them as chains on
nets of high fanout such as ``rxp_port_up``. The flow removes these buffers
at floorplan and buffers again after placement, and nets that ABC left
unbuffered are buffered then too, so the slacks above include delay that
will not stay. The logic levels alone exceed one period on the paths of
``grm_ibuf``, ``grm_conn`` and ``grm_xsch``, which all pass through the
matcher. The paths from the APB pins are short in logic and slow because of
their unbuffered nets, and are to be checked again after placement.

The units synthesized alone, before and after the changes of this release,
are described below.

The allocator was synthesized alone and flat with Yosys and ABC onto the
slow-corner SG13G2 library (1.08 V, 125 C). Its figures before and after
each term was built once are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Coarse cells
     - 41,908
     - 57,507
   * - Longest path in generic gates
     - 45
     - 62
   * - Flip-flops
     - 15,422
     - 15,396
   * - Mapped cells
     - none, ABC stopped after 90 minutes (about 396,000 generic cells)
     - 163,440
   * - Worst slack, 3.1 ns input and output delay
     - not known
     - -10.1 ns

The mapped cells and the slack were measured before the hand-over at the
lookup result and the per-VN arbitration on the inverse VN table were added
(64,242 coarse cells then), because a flat mapping run takes over an hour.
The generic-gate path grew with the hand-over at the lookup result, which
runs from the lookup result through the request gather and the grant
stage's hand-over test into the input VC state, and with the choice of one
accepting VC per input port.

In the mapped netlist the worst path runs from ``cfg_conn_commit_cnt``
through the commit comparison to the request state of every input VC, about 28 gate levels.
Most of its delay sits on high-fanout nets that ABC leaves unbuffered. The
allocator is still four times the aim of 40,000 cells. The connection and
request registers of the 80 input VCs with their update multiplexers, the
request gather and the 144 output VC and VN arbiters make up most of it.

The allocator was then split by function into the lookup results and
request gather (``grm_conn_req``), the grant stage (``grm_conn_grant``), the
hand-over and acceptance stage (``grm_conn_accept``), the reservations
(``grm_conn_rsv``) and the output VC state (``grm_conn_ovc``), and its long
paths were shortened with no change of behaviour in any cycle and no added
stage. The commit is applied after the request gather and at the end of the
acceptance instead of at the head of both. The hand-over test at the lookup
result starts from terms of the registers, and each input VC picks its
group adaptive port in parallel with the choice of one VC per port. The
arbiters and pointers use prefix ORs instead of adders, and the request and
connection registers select the late acceptance and hand-over terms last. A
waiting single-mode request names exactly one port, because the lookup
fails every other single route, so the ports a request asks for follow from
its port set and ``port_up`` without the test of the whole set. The bound
checker asserts that rule.

The allocator was synthesized alone and flat with Yosys up to the generic
gates, with no mapping. Its figures before and after the split are given in
the following table. Coarse cells are counted before the fine gate mapping.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before the split
     - After the split
   * - Coarse cells
     - 57,507
     - 64,891
   * - Generic gates
     - 277,056
     - 273,675
   * - Longest path in generic gates
     - 62
     - 41
   * - Flip-flops
     - 15,476
     - 15,476

Before the split the longest path ran from ``port_up`` through the dead
test of every waiting request, the acceptance, the group adaptive pick of
the accepted VC and the output VC take into ``ovc_prio_q``. After it the
longest path runs from ``cfg_conn_mcast_wait`` through the multicast wait
comparison, the per-VN arbiter of ``grm_conn_rsv`` and the award into
``held_q``. A path of the same depth runs from the lookup result through
the busy test of its input VC, the hand-over test and the request update
into ``req_q``. Both are still longer than about 35 generic levels, the
most a path between flops can take at 96 MHz, so the allocator is not expected to meet
timing yet. The generic gates hardly fall, because the group adaptive pick
now sits in every input VC, and the connection and request registers with
their update logic, the request gather and the arbiters still make up most
of the unit. The mapped cells and the slack of the split allocator were not
measured, because a flat mapping run of the allocator takes over an hour.

The lookup unit (``grm_hdr``) was synthesized alone with Yosys and ABC onto
the slow-corner SG13G2 library and timed with OpenSTA at 10.417 ns, with
3.1 ns of input and output delay on every port but ``clk``. The figures
before and after the lookup arbiter was moved a cycle ahead of the table
reads are given in the following table. ABC inserts no buffers, so the
unbuffered slack is set by single high-fanout nets. The buffered figure is
taken after OpenROAD ``repair_design`` on the same netlist, with wire-load
estimates and no placement.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - ``grm_hdr``
     - Mapped cells
     - Area
     - Worst slack, unbuffered
     - Worst slack, buffered
   * - Arbiter and lookup in one cycle
     - 19,520
     - 0.212 mm2
     - -5.82 ns
     - -4.98 ns
   * - Arbiter a cycle ahead
     - 19,320
     - 0.215 mm2
     - -8.66 ns
     - -1.19 ns

The remaining buffered path runs from the requests through the two-pick
round robin into the pick register. Without buffers it is set by the load
enable of the 80-bit pointer register (138 loads on one gate). A lookup
from a held pick has -0.74 ns unbuffered, and a lookup of a lone request,
which reads the request vector in its own cycle, -3.97 ns. The unloaded
latency of 9 and 10 cycles is at the limit of the specification, so no
cycle is left for a further lookup stage.

The configuration unit (``grm_cfg``) was synthesized the same way. Its
21,702 flip-flops hold the shadow and live tables and take 1.06 mm2 of its
area. With the table entries selected by direct index and each repair
loaded from its own shadow entry, the unit maps to 110,472 cells and
1.90 mm2, against 110,186 cells and 1.93 mm2 with the per-entry address
comparisons, and its generic cells fall from 30,197 to 10,665.

The register port of ``grm_cfg`` now decodes an access in the cycle before
it. APB holds ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` from the setup
phase on, and the in-band engine holds its command until it is answered, so
the registered decode, value checks and commit test belong to the access
itself. A local access still completes without a wait state, except an
access phase held through reset, which waits one cycle for its decode. The
counter request to ``grm_stat`` and the ``BABBLE`` clear to ``grm_bcst``
leave ``grm_cfg`` from flip-flops, and ``grm_stat`` reads a counter in the
cycle it sees the request, so a counter read keeps its four wait states.
In ``grm_hdr`` the parity and legality of every route entry are found
ahead of the address select.

The longest paths in Yosys generic gates, measured on each unit alone
before and after these changes, are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Unit
     - Before
     - After
     - Longest path after
   * - ``grm_cfg``
     - 55
     - 33
     - ``psel`` through the access select, the ``VN_MAP`` conflict check
       and ``local_write`` into ``ERROR``
   * - ``grm_bcst``
     - 33
     - 33
     - The last sequence of the channel through the echo test into
       ``babble_q``
   * - ``grm_stat``
     - 23
     - 27
     - ``cfg_stat_addr`` through the request decode and the counter select
       into the update pipeline
   * - ``grm_hdr``
     - 52
     - 42
     - The held pick through the VN entry, the inverse entry and its
       parity check, the VC test and the error class into the lookup result

``make synth SYN_TOP=grm_stat`` meets setup at both corners, with 3.387 ns
at the slow corner and 5.495 ns at the fast corner, and fails hold only at
the SRAM inputs described above. ``make synth SYN_TOP=grm_cfg`` maps the
unit to 289,627 cells, 155,321 of them buffers, in 3.25 mm2. Its worst
setup slack at the slow corner is -113.8 ns over 21 logic levels, from
``psel`` into the shadow inverse VN table, and nearly all of it sits on two
nets of 1,412 and 1,787 loads (the access select and a shadow write
enable) that ABC leaves without buffers, so the figure is to be taken
again after buffering.

The matcher (``grm_xsch``) alone was synthesized flat with Yosys and mapped
onto the slow-corner SG13G2 library with ABC at a 10,417 ps target. The
figures are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - RTL
     - Generic gates
     - Generic depth
     - Mapped cells
   * - Before sharing the request terms
     - 153,540
     - 205 levels
     - 109,718 (1.23 mm2)
   * - Today
     - 152,300
     - 131 levels
     - 104,410 (1.24 mm2)

The depth fell once the starved branches were gathered per output VC
instead of written into the sink-timer vector one input VC after another.
The longest path now runs from an abort through the closed output VCs, the
requests, the second iteration and an output slot into a credit counter.
The size is far above the aim of 40,000 cells. About 58,600 generic gates
(35,100 of them multiplexers) are in the body of ``grm_xsch``, where whole
connection and window entries are selected by VC index for the aborts, the
look-ahead state and the final stage. The 20 request blocks, two per input
port, hold most of the rest.

The input buffer (``grm_ibuf``) was synthesized alone with
``make synth SYN_TOP=grm_ibuf`` and timed at the slow corner. Its figures
before and after each change are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - RTL
     - Mapped cells
     - Worst setup slack, slow corner
     - Worst path
   * - Pool sum in the credit cycle
     - 33,713
     - -3.70 ns
     - ``u_space.words_q`` through the held sum, the pool sum and the pool
       arbiter to ``credits_q`` and ``pool_prio_q``, 72 to 80 levels
   * - Pool sum two cycles ahead
     - 34,308
     - -0.890 ns
     - Link RAM output through the link check and the head search of the
       descriptor queue to ``req_addr_byte``, 25 levels
   * - Head search without the pushed descriptor
     - 34,251
     - +0.007 ns
     - The same start and end points, 15 levels

The held count of each VC is now a flop of its own, the share limit is
registered, and the pool sum is taken two cycles behind the held counts.
The pool words granted or taken by uncredited words in those two cycles are
added back before the pool is checked, so the pool never runs past 376
words. Quota credits are issued in the same cycle as before, and a pool
credit for a freed word can follow two cycles later than before. The link
RAM reaches its output 6.56 ns after the clock at the slow corner, so a
path from it has about 3.4 ns left for logic after the clock uncertainty
and setup time. The hold figures of -0.423 ns (slow) and -0.198 ns (fast)
are at the SRAM inputs, as in the full run above.

The unloaded latency stays at 9 and 10 cycles (``make latency``), and
``make rate`` gives the same figures as before. The worst output of
``make throughput`` moved from 95.70 % to 94.86 % of the offered load on
seed 1 and from 94.53 % to 95.56 % on seed 2, so the change is within the
spread between seeds. A freed pool word still returns two cycles late.
Counting the pool words freed in those two cycles beside those taken would
remove the delay.

Deliberate Test Faults
======================

Five rows left the mutant table because their lines are gone: M06 in the
table decoders, M23 and M28 (the waived row) in the allocator, and M14 and
M15 in the input buffer's descriptor queue and space accounting. Their lines
were rewritten when the tables were read by direct index, when the allocator
was rebuilt and when the space accounting was pipelined. Rows M31 to M35 were
drawn with seed 14 over the files of the units in ``make mutants``, so the
table holds 30 rows again. M35 survives and is waived, the only waiver: it
starts the receive port's lowest-VC search two steps past its eight open
flags, and bits that do not exist read as X, on which no branch is taken, so
the search returns the same VC.

Four more rows left the table when the matcher and the input buffer were
rebuilt: M09 in the descriptor queue, M22 in the matcher's credit counters
and M25 and M27 in the matcher. Rows M36 to M39 were drawn in their place
with seed 15 over the files of the units in ``make mutants``.

Checks Not Yet in CI
====================

The deliberate faults of the matcher pipeline tests run outside CI (see
the verification plan, section Matcher Pipeline Faults). Of the four rows
run, P03 (the source timer running while a grant of its VC is in flight)
and P04 (a close or port loss no longer killing the final grant it meets)
were caught by no test of their rows, so ``pipe_source_limit``,
``pipe_source_run``, ``pipe_inflight_cut``, ``pipe_down_inflight``,
``pipe_abort_inflight`` and ``pipe_flush_waiting`` are not yet shown to
fail on a fault of their own logic. Rows P05 to P08 have not been run.

``make pnr`` and ``make gates`` run outside CI. Their state is given in
section Synthesis and Timing. The performance figures run outside
``make test`` because each takes minutes. The Verilator lint of the build
with the bound checkers is not part of ``make lint``, because it takes
several minutes more. The checkers are compiled with every simulation and
checked there by slang.

``make coverage`` is part of the test command. The testbenches are built
once, with coverage, and the coverage step merges the data of the test run.
Verilator joins its split C++ again into one file per build job unless
its output groups are turned off, and each such file of the top level took
over 20 minutes to compile. The build now keeps every split file an object
of its own. A run of ``.ci/run`` in a clean clone then took 22 min 44 s on
eight cores shared with two other top-level builds, within the half-hour
aim, and the top-level build took 9 min 14 s of it with four jobs and an
empty compiler cache. The largest objects left are the test coroutines of
the top-level testbench, into which Verilator inlines the test tasks
(30,000 to 39,000 lines each, about 3 min of processor time each), and the
input VC logic of the allocator (236 s and 2.2 GB). A machine with two
cores has not been timed.

``make elab`` checks the RAM wrappers as black boxes, because their
simulation models stand in for IHP macros in the shipped build. Each
instance is elaborated with its own parameters before it is emptied, so its
ports keep their widths.

Area
====

The stall timers (``grm_tmo``) map to 47,791 cells, 9,268 of them ABC
buffers, and 0.62 mm2 of cell area in the second run of ``make synth``,
about 240 cells per timer for the 160 timers with their port arbiters. Each
timer holds a 20-bit count of its run cycles and compares it with its
port's live limit, so a limit committed during a stall applies at once.
