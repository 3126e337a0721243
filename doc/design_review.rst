.. ============================================================================
.. design_review.rst : plan review findings and their fixes
.. ============================================================================

=========================
Grommet-RSW Design Review
=========================

.. sectnum::

Plan Review
===========

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it step by step,
and each fault they could show is kept here with its failing case and the fix
made to the plan. Every fix is part of the interface specification.

The findings of the review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - DR-1
     - With the buffer nearly full, or a backlog sitting in one bank, a
       credited word arrives while the only bank with a free word is being
       read. The word is lost or overwrites a live word. Writes that
       alternate between a flowing and a stalled VC fill one bank with the
       stalled VC's words.
     - High
     - Writes pass through a four-word FIFO to the emptier bank. Reads from
       a bank are held off while received words wait and the other bank has
       at most one free word. Quota plus share is capped at 128 words per VC.
     - ibuf unit test with the alternating stalled and flowing pattern on a
       near-full buffer, top-level isolation run with one stalled VN
     - ibuf unit test passes. Isolation is missed (``make isolation``, see
       the known-issues list)
   * - DR-2
     - A VC sends packet A to a port with slow credits and packet B to
       another port. B is connected while A is open, and A's middle words
       leave on B's port.
     - High
     - An input VC holds one connection. The next one is prepared while the
       tail waits and takes effect when the tail is granted on its last
       branch.
     - Top-level test of back-to-back packets on one VC to two outputs, one
       starved of credit, with the order and interleave checks
     - Passes
   * - DR-3
     - A deleted packet ends past byte 0 of its last word. Its last output
       word has no slot, and it collides with the next owner of the released
       output VC.
     - High
     - Slots are charged per output word, and such a tail takes two
       consecutive slots of its port. The descriptor marks the end-marker
       position.
     - Top-level test of deleted packets at every end-marker position on a
       busy port, with the output VC handed at once to a non-deleted packet
     - Passes (deleted_handover)
   * - DR-4
     - A codec with a one-word VC buffer. The deleted head takes the only
       credit and sends nothing, the next word has no credit, and the sink
       timer spills a healthy packet.
     - Medium
     - Credits are charged per output word. A deleted head takes none and a
       tail past byte 0 takes two.
     - Top-level test with a one-credit codec model and deleted packets of
       one, two and three words
     - Passes (one_credit)
   * - DR-5
     - Iteration 2 of one match sends word k to a multicast branch while
       iteration 1 of the next match, reading stale residue, sends it there
       again.
     - High
     - A final stage rebases the later match on what the earlier one took
       and is the only place a grant is cancelled.
     - xsch unit test with random multicast residues under contention,
       checking one delivery per word and branch, and the top-level
       multicast scoreboard
     - xsch unit test passes on seeds 1 to 5, top-level random and
       multicast tests pass on seeds 1 to 3
   * - DR-6
     - After a sink timeout, the first returned credit of the released
       output VC is spent both by the new owner's head and by the owed EEP.
       The codec is overrun or a word is lost, and the EEP collides with
       another VC's word.
     - High
     - The owed EEP is granted like a word, taking the next credit and a
       port slot, and the new owner waits until it has gone.
     - Top-level test of a sink timeout followed at once by a new packet on
       the same output VC, with credits returned one at a time, and xsch
       unit test closing new owners while an EEP or a second word is owed
     - Passes (owed_eep, xsch unit test on seeds 1 to 5)
   * - DR-7
     - ``rst_n`` pulses alone with ``link_up`` high. The router's credits
       are zero and the codec never announces again, so every output is
       dead, and old receive credits deliver a fragment as a new packet.
     - High
     - A ``port_ready`` output per port. Credits flow only while
       ``link_up`` and ``port_ready`` are both high, and either falling
       drops all credits and ends the open packets.
     - Top-level tests of reset alone in mid-traffic, disable and enable
       in mid-packet and a forced integrity flush, each followed by traffic
       and an APB access in the first cycle after
     - Reset, link-down, disable and integrity flush tests pass
   * - DR-8
     - A multicast reserves two output VCs, a commit moves its route, it
       completes on the new ports, and the old reservation blocks the VN on
       the old ports for good.
     - High
     - A reservation belongs to its pending request and is cleared when
       the request is accepted, looked up again, spilled, or cut by a port
       going down or being flushed.
     - Top-level test that commits a route change while a multicast holds
       a reservation, then sends unicast to the old branches
     - Allocator unit test and mcast_route_commit pass
   * - DR-9
     - Two parallel links join two routers. The second copy of each message
       is a repeat that also fails the rate check, so the healthy link is
       flagged as babbling.
     - Medium
     - The repeat check runs before the rate check, and a repeat leaves the
       rate state alone.
     - Top-level broadcast test delivering every message on two ports in
       quick succession
     - bcst unit test and bcst_babble pass
   * - DR-10
     - A multicast's last word reached one branch and not yet another,
       which has no credit, and the source stops. The source timer never
       starts because a word is still owed.
     - High
     - The source timer runs while no word is waiting that no branch has
       received, and its expiry closes every branch.
     - Top-level test of a source stall on a multicast with one branch
       starved of credit and a long or disabled sink timeout, checking
       release within the timeout plus 16 cycles
     - source_stall, release and source_held_words pass (release 5 cycles
       past the limit, ``make release``, seed 1)
   * - DR-11
     - Allocation after the tail's grant leaves two idle slots per packet,
       so one VC of 16 to 83-byte packets misses line rate.
     - Medium
     - The next allocation is prepared before the tail is granted, and the
       smallest packet size at line rate on all link ports is stated.
     - Measured run of back-to-back short packets on one VC and on all
       eight link ports, reporting the sustained rate per size
     - Missed, see the known-issues list
   * - DR-12
     - One-word packets on many ports give several counter events per
       cycle, more than one RAM update per cycle can absorb.
     - Medium
     - One accumulator per counter, flushed round robin into a two-port
       RAM.
     - Top-level test of one-word packets on every port through all VCs,
       comparing every counter with the reference model
     - stat unit test and stat_counters pass

Second Reading
==============

A second reading of the plan, against the behaviour decided since, found six
more faults. They are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - SR-1
     - The bank protection rule counted credits the codec had not used.
       With many unused credits outstanding it held off reads of both banks,
       so no word of the port was ever read again.
     - High
     - Reads are held off only while received words wait in the write FIFO
       and the other bank has at most one free word. Unused credits never
       hold off a read.
     - ibuf unit test with every credit outstanding and unused while the
       buffer drains
     - ibuf unit test passes
   * - SR-2
     - A deleted tail past byte 0 needs two credits and its output VC has
       one. The sink timer waited for zero credits and never started.
     - High
     - The sink timer runs whenever the output VC has fewer credits than its
       owner's next word needs.
     - Top-level test of a deleted tail past byte 0 with the codec holding
       back its second credit
     - sink_stall passes
   * - SR-3
     - After a framing or credit error the rest of the packet was routed as
       a new packet, or the packet was delivered short with a good EOP.
     - High
     - The faulty word ends the packet with EEP, a credit error ends an open
       packet with EEP from the VC's reserve word, and the VC discards its
       input up to the packet's end marker.
     - rxp unit test and top-level test of every framing error and of a
       word without credit in mid-packet
     - rxp unit test and framing test pass
   * - SR-4
     - A commit that copied every shadow entry would carry an upset in an
       unwritten shadow entry into a good live entry.
     - Medium
     - A commit copies only the entries written since the last commit.
     - cfg unit test that corrupts an unwritten shadow entry and commits
     - cfg unit test, scrub_restore and scrub_invalidate pass
   * - SR-5
     - A multicast that needs all its branches unreserved at once starves
       behind two disjoint pairs of multicasts that keep reserving its
       branches in turn.
     - High
     - One reservation per VN at a time, awarded in round robin among the
       multicasts that have waited ``MCAST_WAIT`` cycles, with a stated
       bound on the wait.
     - Top-level test of five overlapping multicasts in one VN, checking
       each against the wait bound
     - Allocator unit test passes with five streams, mcast_overlap passes
       with two and mcast_reservation with five, each on seed 1
   * - SR-6
     - A broadcast echo arriving after a newer message could mark a healthy
       port as babbling or be forwarded again.
     - Medium
     - A message up to 127 behind the last forwarded sequence of its channel,
       or equal to it, is a repeat and leaves the rate state alone. The
       sequence is forgotten after ``BC_QUIET``.
     - Top-level broadcast test on a ring with delayed echoes and a
       restarted source
     - bcst unit test and bcst_forward pass

Code Review
===========

A code review of the RTL and the verification environment, once the packet
path ran end to end, found the six faults below. Each is tracked with its fix
and the run that shows it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - CR-1
     - The allocator and the matcher each did two arbitration levels with
       wide muxing in one cycle, and neither had been through synthesis.
     - High
     - The allocator is split into a grant stage and an accept stage, one
       arbitration level each. Each of its terms is built once: requests
       are gathered per input port and output VC, a grant is checked at its
       output VC and steered back to the asking VC by one multiplexer, one
       VC per input port accepts in a cycle, and reservations are arbitrated
       per VN on the live inverse VN table. The matcher keeps one grant and
       one accept arbiter per stage.
     - ``make synth`` at full size, with the cell count per unit
     - Missed after two runs of the full block. In the second, the
       allocator maps to 529,172 cells with -24.3 ns and the matcher to
       303,156 cells with -20.4 ns at the slow corner, both on paths through
       the matcher's combinational outputs. The allocator is split since,
       with its longest generic path cut from 62 to 41 levels. The matcher
       is pipelined in this release (see the matcher pipeline review), so
       the paths through its combinational outputs are gone, but the
       rebuilt matcher has not been synthesized yet. The failing paths are
       listed in the known-issues list
   * - CR-2
     - The matcher picked one candidate VC per input before the output
       grant, so an input whose VCs held words for several free outputs
       requested only one VC's outputs in an iteration.
     - High
     - Request, grant and accept: every input requests every output that
       any of its VCs has a word for, outputs grant by round robin, inputs
       accept one VC and all its granted branches, and pointers move only
       on first-iteration accepts.
     - ``make throughput`` before and after, random top-level tests
     - Built. Worst output 96.0 % before, 95.35 % after, 95.70 % with the
       rebuilt allocator and 89.31 % with the pipelined matcher (target
       99 %, seed 1). The loss of the pipelined matcher is described in the
       known-issues list. Generic depth of the matcher 131 levels before it
       was pipelined, 205 before its request terms were shared.
   * - CR-3
     - Back-to-back packets on one VC cost at least three cycles each, so
       one VC of short packets missed line rate.
     - Medium
     - The matcher requests the next head in the slot after the tail. A
       lookup result whose output VCs are all held alone by its own input VC
       takes them in the cycle it arrives, so the allocator has the next
       connection ready by then.
     - ``make rate`` with 16-byte, 24-byte and one-word packets, and the
       allocator unit test
     - Missed for 16-byte and one-word packets: 0.668, 1.000 and 0.335
       words per cycle for 16-byte, 24-byte and one-word packets with the
       pipelined matcher (0.753, 0.668 and 0.251 before it). See the
       known-issues list
   * - CR-4
     - Random traffic used ports 1 to 8 and one seed, so the internal
       stream port was never a source or a destination.
     - Medium
     - Port 9 takes part in every random test, checked by the test, and
       each random test runs on three fixed seeds.
     - ``random_traffic``, ``multicast_group`` and ``mixed_traffic``, seeds
       1 to 3
     - Built, and each of the three tests fails unless every codec port
       sent and received packets. random_traffic, multicast_group and
       mixed_traffic pass on seeds 1 to 3
   * - CR-5
     - ``make elab`` did not check undriven and multiply driven nets in
       Yosys.
     - Medium
     - ``check -assert`` runs module by module before flattening, with the
       RAM wrappers as black boxes. The flattened loop check stays.
     - ``make elab``
     - Passes in about two minutes
   * - CR-6
     - ``make lint test elab mutants`` took about 25 minutes on eight cores.
     - Medium
     - The targets run in parallel (``make -j4``), simulator builds reuse
       unchanged objects through ccache, and mutant copies share the
       cache. Each make slot of the CI run compiles with a quarter of the
       cores, so the four slots together never run more compilers than
       there are cores.
     - ``.ci/run`` in a clean clone
     - 16 min 54 s on eight cores in a clean clone for the four targets
       (25 min before), past the aim of ten. The full command with
       ``formal`` and ``coverage`` took 22 min 44 s in a clean clone on
       eight shared cores, within the half-hour aim

Matcher Pipeline Review
=======================

The first full synthesis showed the matcher's requests, both iterations, its
final stage and the input buffer's window update forming one loop within a
cycle. The matcher was rebuilt as a pipeline in which every stage starts
from flip-flops: requests and iteration 1 in one cycle, iteration 2 and the
read launch in the next, and a commit in the third. The next packet's lookup
was moved to the write of its head. The pipeline was reviewed against the
specification before it was built, and the findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - MR-1
     - The head of a two-word packet waits for iteration 2 of one match
       while the next match counts it as taken, requests the tail and wins.
       The tail releases the output VC, the head then fails, and the packet
       never ends on that output VC.
     - High
     - A VC whose request is left over for iteration 2 makes no request in
       the next match, so every grant names the VC's actual next word. A
       grant is cancelled only by a close, an abort or a port loss since it
       was formed, and then every later grant of the VC is cancelled with
       it.
     - ``pipe_short_contention`` on seeds 1 to 3, matcher unit test on
       seeds 1 to 5
     - Passes
   * - MR-2
     - A deleted tail past byte 0 is granted in iteration 2, and before its
       second word is owed the same VC's next head passes straight to the
       output VC and is sent between the tail's two output words.
     - High
     - A second word is owed from the registered grant that creates it,
       and while it is in flight or owed no word of the output VC's next
       owner is requested, the same input VC included.
     - ``pipe_deleted_straight``
     - Passes
   * - MR-3
     - A deleted head takes no output slot, so another input's word is
       granted the same crossbar output in that cycle and one of the two is
       lost.
     - High
     - Every input word delivered to a branch takes a slot of the branch's
       port. Credits alone follow output words.
     - ``pipe_deleted_heads`` on seeds 1 to 3
     - Passes
   * - MR-4
     - A sink-stall close on an output VC with no credit owes an EEP. Sent
       at once it leaves without a credit, and given the whole port while
       it waits it stalls every other VN of the port.
     - High
     - An owed word is eligible only when its output VC holds a credit, then
       takes its port's slot ahead of the inputs, and meanwhile blocks only
       its own output VC.
     - ``pipe_stall_rate``
     - Passes
   * - MR-5
     - The address-only packet on a deleting branch is head and tail with
       its marker at byte 1. Charged as a deleted head it sends no EOP, and
       charged as a tail past byte 0 it takes a credit that is never used.
     - High
     - The output words of a word follow from its head, tail and marker
       bits together, and a deleted head that is also a tail makes exactly
       one output word.
     - ``pipe_credit_stream`` on seeds 1 to 3
     - Passes

Pending Requests, Pool Rule and Offered Load Review
===================================================

The early requests of pending VCs in the matcher, the pool rule and bank
rule of the input buffer and the open-loop method of the performance
figures were reviewed against the specification before they were built. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - PR-1
     - A switch that isolates perfectly is measured over a fresh random
       window of 200,000 cycles in each phase. A VN's delivered load
       differs by 2 to 4 % between two windows from packet sizes alone, so
       the 1 % limit fails on most VNs.
     - High
     - Both phases replay the same seeded traffic from reset. Every source
       draws its packets from a generator of its own, seeded by the seed and
       the port, on its own schedule.
     - ``make isolation`` (equal packet signatures in both phases),
       ``isolation_replay``
     - ``isolation_replay`` passes with a change of 0 on every VN
   * - PR-2
     - An empty VC is credited to its quota plus the share limit. A
       128-word packet arrives, and its head waits 300 cycles for an output
       VC that another input holds while 112 pool words sit in the VC, so
       the flowing VCs of the port get no pool credit.
     - Medium
     - Pool credits go only to a VC whose open packet, or with none open
       its oldest buffered packet, holds its connection, from the cycle
       after the allocator's connected flag is set. Any other VC, an empty
       one included, is credited to its quota and no further. Credits
       already issued are never withdrawn.
     - ibuf unit test (an empty VC and a waiting VC held to their quota
       beside a flowing VC, the first pool credit in the cycle after the
       connection), ``pool_wait``
     - Passes. The static share limit alone gave a lower worst output in
       ``make throughput`` on seeds 1 to 3 and a larger change in
       ``make isolation`` on seed 1, so this rule is kept
   * - PR-3
     - A pending unicast VC requests early. Iteration 2 grants word E1 at
       the edge where its port's loss is registered, the next match's
       grant, formed before the loss and counting E1 as granted, reads E2,
       and only E1's grant is cancelled at commit, so E2 leaves ahead of E1.
     - High
     - A grant whose branch is closed, aborted or lost by its commit,
       whenever that happened, is cancelled, and so is every later grant of
       its input VC in flight.
     - xsch unit test (closes, aborts and port losses aimed at the cycle of
       an iteration-2 grant of a pending VC, second words arriving a cycle
       late), ``pipe_cut_pending_down``, ``pipe_cut_pending_disable``,
       ``pipe_cut_pending_close``
     - Built. A pending unicast VC requests early, and a hit cancels every
       grant in flight on its port and every later grant of each VC so hit.
       The unit test and the three ``pipe_cut_pending`` tests pass
   * - PR-4
     - Both banks fill together, each with as many free words as credited
       writes outstanding, so reads are held back from both. Once the
       writes land, both banks have no free word and no write outstanding,
       the rule still holds and the port never reads again.
     - High
     - Reads from a bank are held back only while received words wait in
       the write queue and the other bank has at most one free word. A
       credit the codec has not used never holds a read back, and a full
       buffer with no word waiting always drains. The rule of the review
       notes, which counts outstanding credits as writes still due, was
       built and taken back, because an idle VC's unused quota credits then
       held reads back for ever and a buffer of the formal harness build did
       not drain.
     - ibuf unit test that fills the buffer with every credit landed, and
       again with 24 credits left unused, then opens the sinks and requires
       the buffer to drain, ``full_drain``
     - Passes
   * - PR-5
     - One input VC is served at half rate. Its port accepts 94 % of its
       load, but each output loses under 1 % because its load comes from
       seven or eight sources, and the run passes.
     - High
     - Every source must also have at least 99 % of the words it generated
       in the window accepted.
     - ``make throughput``, which checks both and prints both
     - Built. The target is missed (see the known-issues list)
