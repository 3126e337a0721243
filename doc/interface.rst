.. ============================================================================
.. interface.rst : Grommet-RSW interface specification
.. ============================================================================

=======================================
Grommet-RSW Routing Switch Datasheet
=======================================

.. sectnum::

Description
===========

Grommet-RSW is a ten-port, non-blocking wormhole routing switch for a
SpaceFibre-class payload network. Packets are SpaceWire-format (destination
address bytes, cargo, then EOP or EEP) and move between ports as 64-bit words
with byte flags, so the switch never sees control words or 8b/10b symbols.
Each port has eight virtual channels (VCs), and each <port,VC> is bound to one
of 64 virtual networks (VNs). A packet is forwarded word by word from its input
VC to one output VC (single and group adaptive modes) or to several (multicast)
and is never stored whole before it is forwarded.

The block has one clock, ``clk`` (96 MHz), and one active-low asynchronous
reset, ``rst_n``, which is synchronized on release inside the block. Every
signal is synchronous to the rising edge of ``clk`` and there is no clock
domain crossing. All routing, VN, timeout and broadcast behaviour is selected
in registers at run time.

The ports are numbered as shown in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Port
     - Kind
     - Codec side
   * - 0
     - Configuration
     - In-band command engine inside the block, no pins
   * - 1 to 8
     - Link
     - SpaceFibre port codec at 5.0 Gbit/s
   * - 9
     - Internal stream
     - Same pins and rules as a link port

The shipped build has ``NUM_PORTS`` = 10, ``NUM_VCS`` = 8, ``NUM_VNS`` = 64
and 512 buffer words per input port. Reduced builds for formal proofs and
layout change these sizes through the macros ``GRM_NUM_PORTS``,
``GRM_NUM_VCS``, ``GRM_NUM_VNS`` and ``GRM_BUF_WORDS``. All numbers below are
for the shipped build. A reduced build keeps the shipped register addresses,
and its counter indices are those of section `Counters`_ with ``NUM_VCS`` for
8, ``NUM_PORTS`` x ``NUM_VCS`` for 80 and ``NUM_PORTS`` for 10, where the bases
160 to 400 are 2 to 5 times 80 and 460 is 5 x 80 + 6 x 10.

Signals
=======

Port groups
-----------

The pins of ``grm_top`` are listed in the following table. Per-port signals
are packed arrays indexed ``[NUM_PORTS-1:1]``, so element ``p`` belongs to port
``p`` and port 0 has no element. A signal of width ``[NUM_PORTS-1:1][W-1:0]``
carries ``W`` bits per port. Inputs are sampled on the rising edge of ``clk``
and outputs change only after it.

.. list-table::
   :header-rows: 1
   :widths: 16 24 7 35 18

   * - Signal
     - Width
     - Dir
     - Function
     - In reset
   * - ``clk``
     - 1
     - in
     - 96 MHz clock
     - running
   * - ``rst_n``
     - 1
     - in
     - Asynchronous reset, active low, release synchronized inside
     - low
   * - ``rx_valid``
     - [9:1]
     - in
     - A word is on the receive pins of port p
     - ignored
   * - ``rx_vc``
     - [9:1][2:0]
     - in
     - VC of the received word
     - ignored
   * - ``rx_data``
     - [9:1][63:0]
     - in
     - Received word, byte k on bits [8k+7:8k]
     - ignored
   * - ``rx_flag``
     - [9:1][7:0]
     - in
     - Flag of byte k on bit k
     - ignored
   * - ``rx_credit``
     - [9:1][7:0]
     - out
     - One-cycle pulse per VC, each grants the codec one word
     - 0
   * - ``tx_valid``
     - [9:1]
     - out
     - A word is on the transmit pins of port p
     - 0
   * - ``tx_vc``
     - [9:1][2:0]
     - out
     - VC of the transmitted word
     - 0
   * - ``tx_data``
     - [9:1][63:0]
     - out
     - Transmitted word
     - 0
   * - ``tx_flag``
     - [9:1][7:0]
     - out
     - Flags of the transmitted word
     - 0
   * - ``tx_credit``
     - [9:1][7:0]
     - in
     - One-cycle pulse per VC from the codec, each grants one word
     - ignored
   * - ``link_up``
     - [9:1]
     - in
     - Codec link is up, level
     - ignored
   * - ``port_ready``
     - [9:1]
     - out
     - Router side of the port is ready, level
     - 0
   * - ``bc_rx_valid``
     - [9:1]
     - in
     - Broadcast message offered by the codec
     - ignored
   * - ``bc_rx_msg``
     - [9:1][79:0]
     - in
     - Received broadcast message
     - ignored
   * - ``bc_rx_ready``
     - [9:1]
     - out
     - Router takes the offered message
     - 0
   * - ``bc_tx_valid``
     - [9:1]
     - out
     - Broadcast message offered to the codec
     - 0
   * - ``bc_tx_msg``
     - [9:1][79:0]
     - out
     - Transmitted broadcast message
     - 0
   * - ``bc_tx_ready``
     - [9:1]
     - in
     - Codec takes the offered message
     - ignored
   * - ``psel``
     - 1
     - in
     - APB4 select
     - ignored
   * - ``penable``
     - 1
     - in
     - APB4 access phase
     - ignored
   * - ``pwrite``
     - 1
     - in
     - APB4 write
     - ignored
   * - ``paddr``
     - [15:0]
     - in
     - APB4 byte address
     - ignored
   * - ``pwdata``
     - [31:0]
     - in
     - APB4 write data
     - ignored
   * - ``pstrb``
     - [3:0]
     - in
     - APB4 write byte strobes
     - ignored
   * - ``pprot``
     - [2:0]
     - in
     - APB4 protection, ignored by the block
     - ignored
   * - ``prdata``
     - [31:0]
     - out
     - APB4 read data
     - 0
   * - ``pready``
     - 1
     - out
     - APB4 ready
     - 0
   * - ``pslverr``
     - 1
     - out
     - APB4 error, valid with ``pready``
     - 0
   * - ``time_value``
     - [63:0]
     - out
     - Last distributed time value
     - 0
   * - ``time_strobe``
     - 1
     - out
     - One-cycle pulse when ``time_value`` is updated
     - 0
   * - ``irq``
     - 1
     - out
     - Interrupt, active-high level
     - 0

The receive, transmit, credit and link signals of ports 1 to 9 form one
codec interface. Port 0 has the same interface inside the block, where the
in-band engine (section `In-band configuration`_) plays the codec.

Words and Packets
=================

Word format
-----------

A word is 64 data bits and 8 flag bits. Byte k is ``data[8k+7:8k]`` with
``flag[k]``, and byte 0 is first. The byte values are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Flag
     - Byte value
     - Meaning
   * - 0
     - any
     - Data byte
   * - 1
     - 8'h00
     - FILL, pads the last word of a packet after its end marker
   * - 1
     - 8'h01
     - EOP, normal end of packet
   * - 1
     - 8'h02
     - EEP, error end of packet
   * - 1
     - 8'h03 to 8'hFF
     - Unknown control value

Framing
-------

A packet is a sequence of words on one VC of one port. Words of different VCs
may interleave word by word, and a word holds bytes of one packet only. Every
word of a packet is full of data bytes except the last, which holds data bytes,
then the end marker (EOP or EEP) at byte e, then FILL up to byte 7. A packet
therefore starts at byte 0 of a word, and byte 0 of its first word is its
address. A received word that breaks these rules is a framing error, and a
packet whose end marker is at byte 0 of its first word is empty. Both are
handled as listed in section `Error cases`_.

The size B of a packet is the number of bytes before its end marker, address
bytes included. Such a packet occupies ceil((B+1)/8) words in the router and
ceil((B+1)/4) 32-bit line slots on the link.

The following rules hold for every packet the router delivers, and the
testbench checks them on every output:

* Packets from one input VC to one output VC arrive in order and whole.
* An output VC never interleaves two packets.
* Every accepted byte appears once on each branch, or the packet is counted
  as spilled and ends with EEP on that branch.

Flow Control
============

Credits
-------

Both directions use per-VC word credits. A pulse on bit v of ``rx_credit[p]``
grants the codec one word on VC v of port p, and a pulse on bit v of
``tx_credit[p]`` grants the router one word on VC v. A credit pulsed in cycle t
may be used from cycle t+1. Each side counts the credits it holds per VC and
sends a word on a VC only while it holds a credit for it. At most one word per
port and cycle is sent in each direction.

The router issues receive credits as buffer space allows. Each input port has
512 words: a quota of 16 words per VC, one reserve word per VC that is never
credited, and a shared pool of 376 words. A credit reserves its word when it is
issued, from the VC's quota first and then from the pool. Buffered words plus
outstanding credits of one VC never exceed 16 plus the port's share limit
(``PORT_CTRL.share``, at most 112). A freed word is credited again.

An input VC is connected while its open packet holds its output VCs, or,
when no packet of the VC is open, while its oldest buffered packet holds
them. An open packet is one whose head has been granted and whose tail has
not. The allocator keeps this state in a register per input VC, which is set
in the cycle after the connection is taken and cleared in the cycle after
the last branch is released by its tail or closed. The next packet's
connection takes effect in the cycle the tail is released, so a VC of
back-to-back packets that get their output VCs in time stays connected from
one packet to the next.

Pool credits are issued only to a connected VC. A VC that is not connected,
an empty VC included, is credited up to its quota of 16 and no further,
because the words of a packet waiting for its output VCs would otherwise
hold pool words that the flowing VCs of the port need. A VC whose connected
state is set in cycle t may receive pool credits from cycle t+1, at most one
pool credit per port and cycle, in round-robin order over the VCs that may
take one. Credits already issued are never withdrawn, so a VC that is no
longer connected can still hold pool credits, and words sent on them are
accepted for the packet behind the one that was connected. Every VC is
always credited up to at least its quota, so no VC is left without credit.

The buffer of a port is built as two banks of 256 words, and in every cycle
one word can be read and one written. A credited word is written in the
cycle it reaches the buffer, or waits in a write queue of four words. To
keep room for such writes, no word is read from one bank while received
words wait to be written and the other bank has one free word or fewer. A
credit that the codec has not used never holds a read back, so a full buffer
with no word waiting always drains. The codec sees this rule only through
the credits, which never wait for it.

Link state
----------

Credits flow only while ``link_up[p]`` and ``port_ready[p]`` are both high. A
credit pulse or a received word in a cycle in which either is low is void.
``port_ready[p]`` is low while the block is in reset, while the live
``PORT_CTRL[p].enable`` is 0 and while the port is flushed after a buffer
integrity error. It lets the codec see a router reset, a disable or a flush
that ``link_up`` alone would hide. When either signal falls, the port is down
and both sides act as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Side
     - Action while the port is down
   * - Router receive
     - Ends every open packet of the port's input VCs with a word holding EEP
       at byte 0, written into the VC's reserve word after the words already
       accepted. A discard after a framing or credit error ends. Ignores the
       receive pins. Drops every credit it has issued. Buffered words,
       including these EEP-ended packets, are still forwarded.
   * - Router transmit
     - Clears its credit counters and keeps ``tx_valid`` low, as given
       below. Closes every branch to the port without an EEP and discards
       the words of those branches as spilled. Empties the port's broadcast
       output buffer.
   * - Codec
     - Drops every credit it holds in both directions. Discards the partial
       packet it was receiving from the router, whose rest is never sent. Starts
       its next transmission with a new packet, because the router has already
       ended the interrupted one.

``tx_valid`` is low in every cycle in which ``port_ready`` is low, and from
the cycle after ``link_up`` falls until the port is up again. The router
samples ``link_up`` at the end of a cycle, so a word can be on the transmit
pins in the cycle in which ``link_up`` falls, and the codec voids it. A word
due on the pins in the first cycle with ``port_ready`` low is discarded by
the router, and its packet counts as spilled.

New packets for a port that is down are handled as listed in section
`Error cases`_. Credits restart from zero when both signals are high again.
The router then announces its receive space with new pulses and waits for the
codec's pulses before it transmits.

Broadcast messages use their own ``valid``/``ready`` handshake on each port
and no credits. A message is transferred in a cycle in which ``valid`` and
``ready`` are both high, and an offered message stays stable until then. A
port that is down neither offers nor takes broadcast messages. A codec keeps
an offered message through the cycle in which ``link_up`` falls.

Routing
=======

Addresses
---------

Only the first byte of a packet is examined. Its meaning is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - First byte
     - Meaning
     - Routing
   * - 0
     - Path address of port 0
     - To the in-band engine, address byte deleted
   * - 1 to 9
     - Path address of port 1 to 9
     - To that port, address byte deleted
   * - 10 to 31
     - Invalid path address
     - Spilled, counted as a routing error
   * - 32 to 255
     - Logical address
     - ``ROUTE[a]`` entry, deletion per output port

Virtual networks
----------------

The live ``VN_MAP`` entry of the input <port,VC> gives the packet's VN. On
every output port considered, the output VC is the one that the live inverse
table ``VN_INV`` lists for that port and VN, so a packet always leaves on the
VC of its own VN. A VN holds at most one VC per port. Path-addressed packets,
including in-band commands, use the same VN lookup.

Routing modes
-------------

A logical address is routed by its ``ROUTE`` entry as shown in the following
table. The set is the entry's 10-bit port set.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Mode
     - Outcome
   * - Single (0)
     - The one port of the set (section `Table rules`_).
   * - Multicast (1)
     - Every port of the set, all branches together or none (section
       `Multicast`_).
   * - Group adaptive (2)
     - Exactly one port of the set, the first whose output VC is free after
       a rotating pointer kept per input VC. The pointer moves past the port
       taken.
   * - 3
     - Illegal, never written (section `Table rules`_)

An entry with an empty port set is invalid. A packet is routed with the tables
that are live when its lookup is made. Packets of one input VC are routed one
after the other, and the next packet's lookup and allocation are prepared
while the current packet is still open. The next connection takes effect in
the cycle the current tail is granted on its last branch, so back-to-back
packets of one VC lose no slot.

Header deletion
---------------

Path addresses 0 to 9 always delete the address byte. A logical address
deletes it on every output port whose bit is set in the entry's deletion mask.
On a deleting branch byte j of the output stream is byte j+1 of the input
packet, so the bytes move one place towards byte 0 and the words are refilled
from the next input word. The following table gives the result for a packet
of B bytes in n = ceil((B+1)/8) input words, with its end marker at byte
e = B mod 8 of the last input word.

.. list-table::
   :header-rows: 1
   :widths: 26 22 22 30

   * - Input packet
     - Words without deletion
     - Words with deletion
     - End marker after deletion
   * - B = 1 (address only)
     - 1
     - 1
     - byte 0 (empty packet)
   * - B = 2 to 7
     - 1
     - 1
     - byte B-1
   * - B of 8 or more, e = 0
     - n
     - n-1
     - byte 7
   * - B of 9 or more, e of 1 to 7
     - n
     - n
     - byte e-1

An address-only packet is delivered on a deleting branch as one word holding
only its end marker at byte 0, and whole on a non-deleting branch. This keeps
every accepted packet ending exactly once on every branch, so packet counts on
input and output agree. The end marker keeps its value (EOP or EEP).

Output words and credits
------------------------

Credits and output slots are charged per output word, as given in the
following table. One output word always takes one credit of its output VC and
one slot (cycle) of its output port.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Input word
     - Branch without deletion
     - Branch with deletion
   * - Head, not tail
     - 1 word
     - none
   * - Head and tail
     - 1 word
     - 1 word
   * - Middle word
     - 1 word
     - 1 word
   * - Tail, end marker at byte 0
     - 1 word
     - 1 word
   * - Tail, end marker past byte 0
     - 1 word
     - 2 words

A deleting branch therefore needs no credit before the packet's second input
word and never sends a word without its credit. The second output word of a
deleted tail past byte 0 is granted on its own, as an owed EEP is, and takes
the next credit of its output VC and a slot of its port. No word of the output
VC's next owner is sent before it, so a codec that holds one credit per VC
receives every packet.

Arbitration
-----------

Each output VC belongs to one VN, and its requesters are input VCs of that VN,
at most one per input port. A free output VC grants its requesters by round
robin over input ports, so packets compete per <port,VC> within the VN. The
round-robin pointer moves past an input only when that input accepts. An
output VC passes straight to the next packet of the same input VC only when no
other input waits for it as that packet is granted, which can be as soon as
its lookup result arrives. Words of different output VCs share their output
port one word per cycle, and words of different VCs of one input port share
that port's buffer read one word per cycle. The order between VCs on a port is
free, and the order within one VC is kept.

Multicast
---------

A multicast takes all of its branches in the same cycle or none. A grant that
is not accepted leaves the output VC free. A multicast that has waited
``MCAST_WAIT`` cycles since its lookup result arrived becomes eligible for a
reservation. A VN holds at most one reservation at a time, and it is awarded in
round-robin order among the eligible multicasts of that VN. The reservation is
taken on all branches of the multicast at once, and a reserved output VC then
grants only its reserving multicast, so the current owners finish their
packets and no new owner starts. The reservation is cleared in the cycle the
multicast is accepted. It is discarded when the multicast is spilled, when a
branch port goes down or is flushed, and when a commit makes its lookup stale.
A repeated lookup starts the ``MCAST_WAIT`` count again.

Let H be the longest time, in cycles, for which any packet of the VN keeps an
output VC once granted (a packet of L output words sent at one word per cycle
keeps it for L cycles). An eligible multicast has at most NUM_PORTS - 1 = 9
other eligible multicasts of its VN ahead of it, and each reservation lasts at
most H + 2 cycles (award, owners finish, accept). With no commit in between, a
multicast is therefore accepted within

   W = MCAST_WAIT + 10 x (H + 2) cycles

of its lookup result, so its first word leaves at most W cycles later than
the unloaded latency of section `Latency`_. With the reset value of 64 and
unstalled packets of at most 2,048 bytes (257 words), W = 64 + 10 x 259 =
2,654 cycles. A multicast leaves on all branches in the same cycle when their
outputs are idle. Each branch takes the packet's words in order, and a word
leaves the input VC only when every branch has taken it.

Timeouts and Spilling
=====================

Timers
------

Each input VC has a source-stall timer and each output VC a sink-stall timer.
Port p's limits are ``TIMEOUT_SRC[p]`` for its input VCs and
``TIMEOUT_SINK[p]`` for its output VCs, in cycles, and 0 disables the timer. A
timer counts consecutive cycles in which its run condition holds, restarts
from zero in any cycle in which it does not, and expires in the cycle its
count is at least the live limit. The timers are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Timer
     - Runs while
     - On expiry
   * - Source stall
     - The input VC has an open packet (head granted, tail not yet granted
       on every branch) and holds no word that no branch has received.
       Branches still waiting for a word another branch already took do not
       stop it.
     - Every branch of the packet is closed, including those waiting for
       credit, and the input VC spills the rest of the packet.
   * - Sink stall
     - The output VC's owner has a word for it, or the output VC owes the
       second word of a deleted tail, and the output VC holds no credit.
     - That branch alone is closed. The input VC continues with its other
       branches and spills the rest of the packet when none remains. When the
       output VC owes the second word of a deleted tail, that tail's branch
       alone is closed, and the new owner keeps the output VC with its timer
       started again.

A closed branch releases its output VC at once and owes an EEP. The owed EEP
is a word holding EEP at byte 0 and FILL after it, and bytes held back on that
branch by header deletion are discarded. It takes the output VC's next credit
and one slot of its port, and no word of the output VC's next owner is sent
before it. A stalled wormhole is released (its closed output VCs are free and
its input VC no longer waits on them) within T + 16 cycles of the first cycle
of the run condition, where T is the timer's limit. When a credit is on hand
the owed EEP is granted within the same bound. In an unloaded switch it is
therefore valid on the transmit pins within T + 16 cycles of the cycle in
which the last word before a source stall was first valid on a transmit pin.

An output VC can owe up to seven EEPs while its codec returns no credit, one
for each owner closed in turn. An output VC that owes five or more takes no
new owner until its EEPs have been sent down to four, so no close is ever
lost and each closed packet ends with its own EEP.

Spilling
--------

A spilling input VC discards its buffered and arriving words up to and
including the packet's end marker without sending them. Spilled words are
freed at least one word every two cycles and their credits are returned to the
codec. A packet counts once as spilled at its input <port,VC> when it is
discarded whole at its lookup or when any of its words is discarded for any
branch. An end word that is void at the codec because ``link_up`` fell while
it was on the transmit pins was not discarded by the router, so a packet that
loses only that word is not counted as spilled.

Port disable and flush
----------------------

Clearing ``PORT_CTRL[p].enable`` and committing it takes port p down, and
setting it again and committing brings the port back. A buffer integrity
error in port p's input buffer (a word freed twice, a word allocated while in
use, a link entry with bad check bits, a descriptor outside the buffer, or a
free count that does not match the VCs' occupancy) sets ``ERROR.INTEGRITY``
and flushes the port. During the flush the port is down, its buffer is emptied
and its free list is rebuilt, after which ``port_ready`` rises again if the
port is enabled. In both cases the port acts as given in section
`Link state`_, and its configuration is kept.

A flush differs from the other ways down in one point. The buffered words of
the flushed port are discarded instead of forwarded, because the buffer can no
longer be trusted. Every packet of the port that has started on an output VC
is closed there with an EEP on each branch, as after a source stall, and no
other word of the port's buffer is sent. The lookups and the requests for
output VCs of the port's packets are dropped with them, so no connection made
for a packet received before or during the flush is used afterwards.

Broadcast and Time
==================

Message format
--------------

A broadcast message is an opaque 80-bit word. Byte k is bits [8k+7:8k], as
laid out in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0
     - Channel, 0 to 31
   * - 1
     - Sequence number
   * - 2 to 9
     - Payload, opaque except on the time channel

Forwarding
----------

The block takes at most one broadcast message per cycle over all ports, and
the cycle in which a message is taken is its arrival cycle. Port 0 is taken
in the cycle after its ``BC_TX2`` write, ahead of the pins. Among ports 1 to 9
a round-robin pointer picks one offering port for the next cycle, so
``bc_rx_ready`` rises one cycle after ``bc_rx_valid`` at the earliest and a
port that keeps offering is taken at most every other cycle. No port waits
more than 20 cycles for its message to be taken.

A message from port p on channel c is handled by the steps below, in order,
against the state left by the messages that arrived before it. The first step
that applies decides the outcome.

#. A channel above 31, a channel whose ``BCAST[c].enable`` is 0, a source port
   outside ``BCAST[c].mask`` and a source port whose ``BABBLE`` flag is set
   drop the message.
#. A message whose sequence is 0 to 127 behind the last forwarded sequence
   of its channel, modulo 256 (equal included), is a repeat and is dropped.
   It does not touch the rate state.
#. A new message arriving fewer than ``BCAST[c].rate`` x 64 cycles after the
   last accepted message of its channel marks port p as babbling. The
   message is dropped, ``BABBLE[p]`` is set and the babbling interrupt is
   raised. A rate of 0 disables this check.
#. Otherwise the message is accepted. Its sequence and arrival cycle become
   the channel's state, and it is forwarded once to every other port in the
   mask that is up.

A message arriving ``BC_QUIET`` x 64 cycles or more after the channel's last
accepted message finds its sequence forgotten, so a restarted source is
accepted. ``BC_QUIET`` = 0 never forgets. After reset no channel has a last
sequence and no last accepted message, so the first message of every channel
passes the rate check.

A message is handled with the ``BCAST`` entry, ``BC_QUIET`` and
``TIME_CHAN`` in force in its arrival cycle. A commit or register write that
completes in cycle t is in force from cycle t+1, so it applies to the
messages that arrive in cycle t+1 and later, and a message that arrived
earlier keeps the settings of its arrival cycle through every step and to
its output buffers. Whether a channel has forgotten its last sequence is
therefore decided when a message arrives, with the ``BC_QUIET`` value of
that cycle.

Each of ports 1 to 9 has an output buffer of two messages and sends its
messages in the order in which they arrived. A message is dropped for a port
whose buffer still holds two messages after that cycle's transfer to the
codec, and for that port only, so a stalled codec never blocks the others.
Port 0 counts as up and has no buffer.

The timing of a message that arrives in cycle t is given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - t
     - Transferred on the pins, or taken from port 0 after a ``BC_TX2`` write
       completed in cycle t-1
   * - t+1
     - Steps of the forwarding rule applied
   * - t+2
     - A ``BABBLE`` bit set by the message reads 1. An accepted message is
       written into the output buffers of its destinations that are up.
   * - t+3
     - Offered on ``bc_tx_valid``, latched in ``BC_RX0`` to ``BC_RX2`` when
       port 0 is a destination, and driven on ``time_value`` with
       ``time_strobe`` high when it is a time message

Port 0 and time
---------------

Port 0 is a broadcast endpoint. A write to ``BC_TX2`` sends the message held
in ``BC_TX0`` to ``BC_TX2`` as if it had arrived on port 0. A message
forwarded to port 0 is latched in ``BC_RX0`` to ``BC_RX2``, replacing the
previous one, and raises the broadcast interrupt.

When ``TIME_CHAN.enable`` is set, every message accepted on channel
``TIME_CHAN.chan`` is also a time message. Its payload is the 64-bit time value
with byte 2 least significant. It is driven on ``time_value`` with a one-cycle
``time_strobe``, latched in ``TIME_LO`` and ``TIME_HI``, and raises the time
interrupt. ``TIME_LO`` and ``TIME_HI`` are read separately, so software that
needs one consistent value reads ``TIME_HI`` again after ``TIME_LO`` and
repeats the pair when it has changed.

Configuration
=============

APB4 access
-----------

The APB4 slave has 32-bit registers at byte addresses on a 16-bit ``paddr``.
``pprot`` is ignored, and ``pstrb`` is ignored on reads. An access completes in
its access phase with ``pready`` high and no wait state, except accesses to
the counter window 0x2000 to 0x2FFF, its unmapped addresses included, and to
``IRQ_STATUS`` and ``IRQ_MASK``, which insert wait states until the
statistics unit answers. An in-band access to them that is already
waiting for an answer is served first. ``pslverr`` is valid with ``pready``.
``pready`` is high whenever ``psel`` is low and the block is out of reset.
Only word-aligned addresses are mapped, so an access with ``paddr[1:0]`` other
than 0 is rejected as unmapped.

A rejected access completes with ``pslverr`` high and has no effect except
that, from the next cycle, its ``ERROR`` bit is set and ``ERROR_ADDR`` holds
its address. The rejections are listed in section `Error cases`_. Writes to
plain control registers honour the ``pstrb`` byte lanes. Bits not listed read
0 and are ignored on write, and write-only registers read 0.

Register map
------------

The registers are listed in the following table. RW1C bits are cleared by
writing 1. Addresses not listed are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 17 20 10 18 35

   * - Name
     - Address
     - Access
     - Reset
     - Function
   * - ``ID``
     - 0x0000
     - RO
     - 0x4752_0100
     - Identification
   * - ``COMMIT``
     - 0x0004
     - WO
     - none
     - Commit written shadow entries
   * - ``COMMIT_CNT``
     - 0x0008
     - RO
     - 0
     - Commits since reset
   * - ``STATUS``
     - 0x000C
     - RO
     - none
     - Port state and shadow state
   * - ``ERROR``
     - 0x0010
     - RW1C
     - 0
     - Error flags
   * - ``ERROR_ADDR``
     - 0x0014
     - RO
     - 0
     - Address of the last rejected access
   * - ``IRQ_STATUS``
     - 0x0018
     - RW1C
     - 0
     - Interrupt status
   * - ``IRQ_MASK``
     - 0x001C
     - RW
     - 0
     - Interrupt enables
   * - ``MCAST_WAIT``
     - 0x0020
     - RW
     - 64
     - Multicast wait before reservation
   * - ``TIME_CHAN``
     - 0x0024
     - RW
     - 0
     - Time channel
   * - ``TIME_LO``
     - 0x0028
     - RO
     - 0
     - Time value [31:0]
   * - ``TIME_HI``
     - 0x002C
     - RO
     - 0
     - Time value [63:32]
   * - ``SCRUB_INFO``
     - 0x0030
     - RO
     - 0
     - Scrubber result
   * - ``BABBLE``
     - 0x0034
     - RW1C
     - 0
     - Babbling flag per port
   * - ``BC_QUIET``
     - 0x0038
     - RW
     - 0
     - Broadcast sequence memory time
   * - ``BC_TX0`` to ``BC_TX2``
     - 0x0040 to 0x0048
     - RW
     - 0
     - Message to send from port 0
   * - ``BC_RX0`` to ``BC_RX2``
     - 0x0050 to 0x0058
     - RO
     - 0
     - Last message delivered to port 0
   * - ``PORT_CTRL[p]``
     - 0x0080 + 4p
     - RW table
     - 0x0000_7001
     - Port enable and share limit, p = 0 to 9
   * - ``TIMEOUT_SRC[p]``
     - 0x0100 + 8p
     - RW table
     - 0
     - Source-stall limit, p = 0 to 9
   * - ``TIMEOUT_SINK[p]``
     - 0x0104 + 8p
     - RW table
     - 0
     - Sink-stall limit, p = 0 to 9
   * - ``BCAST[c]``
     - 0x0200 + 4c
     - RW table
     - 0
     - Broadcast channel, c = 0 to 31
   * - ``VN_MAP[i]``
     - 0x0400 + 4i
     - RW table
     - VN v, valid
     - VN of <p,v>, i = 8p + v, 0 to 79
   * - ``ROUTE[a]``
     - 0x0800 + 4a
     - RW table
     - 0
     - Route of logical address a, 32 to 255
   * - ``VN_INV[j]``
     - 0x1000 + 4j
     - RO
     - see fields
     - Shadow inverse, j = 64p + n, 0 to 639
   * - Counters
     - 0x2000 + 4i
     - RO
     - 0
     - Statistics, i = 0 to 479

``ROUTE[0]`` to ``ROUTE[31]`` (0x0800 to 0x087C) read 0 and reject writes as
unmapped. Addresses past the last entry of a window (``VN_MAP`` from 0x0540,
``VN_INV`` from 0x1A00, counters from 0x2780 up to 0x2FFF) are unmapped.

Control register fields
-----------------------

The fields of the control and status registers are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Register
     - Bits
     - Field
     - Description
   * - ``ID``
     - [31:0]
     - id
     - 0x4752_0100
   * - ``COMMIT``
     - [0]
     - commit
     - Writing 1 commits (section `Tables and commit`_), writing 0 does
       nothing
   * - ``COMMIT_CNT``
     - [15:0]
     - count
     - Commits since reset, wraps
   * - ``STATUS``
     - [9:0]
     - port_up
     - Bit p is ``port_ready`` and ``link_up`` of port p
   * - ``STATUS``
     - [16]
     - dirty
     - Shadow entries written and not yet committed
   * - ``ERROR``
     - [0]
     - VN_MAP
     - ``VN_MAP`` write rejected
   * - ``ERROR``
     - [1]
     - ROUTE
     - Illegal ``ROUTE`` or ``PORT_CTRL`` value rejected
   * - ``ERROR``
     - [2]
     - STROBE
     - Partial strobe on a table window rejected
   * - ``ERROR``
     - [3]
     - ADDR
     - Unmapped or read-only access rejected
   * - ``ERROR``
     - [4]
     - SCRUB
     - Scrubber found a live entry with bad parity, set in the cycle in which
       ``SCRUB_INFO`` is loaded
   * - ``ERROR``
     - [5]
     - INTEGRITY
     - Buffer integrity error on any port, set in the first cycle in which the
       flush holds ``port_ready`` low
   * - ``ERROR``
     - [6]
     - INBAND
     - In-band command packet refused, set in the cycle after the in-band
       error is counted
   * - ``ERROR_ADDR``
     - [15:0]
     - addr
     - Byte address of the last rejected access
   * - ``IRQ_STATUS``, ``IRQ_MASK``
     - [6:0]
     - irq
     - Bits of section `Interrupts`_, 1 in the mask enables
   * - ``MCAST_WAIT``
     - [15:0]
     - wait
     - Cycles before a multicast may reserve, takes effect at once
   * - ``TIME_CHAN``
     - [4:0]
     - chan
     - Channel carrying time, takes effect at once
   * - ``TIME_CHAN``
     - [8]
     - enable
     - Time distribution on
   * - ``TIME_LO``, ``TIME_HI``
     - [31:0]
     - time
     - Last time value, bits [31:0] and [63:32]
   * - ``SCRUB_INFO``
     - [15:0]
     - addr
     - Register address of the last live entry repaired by the scrubber
       (``TIMEOUT_SRC[p]`` or ``TIMEOUT_SINK[p]`` for the two halves of a
       ``TIMEOUT`` entry)
   * - ``SCRUB_INFO``
     - [16]
     - cleared
     - The last repair cleared the entry (1) or restored it (0)
   * - ``SCRUB_INFO``
     - [31:24]
     - count
     - Repairs since reset, stops at 255
   * - ``BABBLE``
     - [9:0]
     - flag
     - Bit p set while port p is babbling
   * - ``BC_QUIET``
     - [15:0]
     - quiet
     - Units of 64 cycles, 0 never forgets, takes effect at once
   * - ``BC_TX0``, ``BC_RX0``
     - [31:0]
     - bytes
     - Message bytes 0 to 3, byte 0 in bits [7:0]
   * - ``BC_TX1``, ``BC_RX1``
     - [31:0]
     - bytes
     - Message bytes 4 to 7
   * - ``BC_TX2``, ``BC_RX2``
     - [15:0]
     - bytes
     - Message bytes 8 and 9. A write to ``BC_TX2`` sends the message.

Table fields
------------

The fields of the table windows are given in the following table. Each field
reads and writes the shadow entry.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Window
     - Bits
     - Field
     - Description
   * - ``PORT_CTRL[p]``
     - [0]
     - enable
     - Port enabled, reset 1
   * - ``PORT_CTRL[p]``
     - [14:8]
     - share
     - Words a VC may hold beyond its quota of 16, 0 to 112, reset 112
   * - ``TIMEOUT_SRC[p]``
     - [19:0]
     - src_stall
     - Source-stall limit in cycles, 0 disables
   * - ``TIMEOUT_SINK[p]``
     - [19:0]
     - sink_stall
     - Sink-stall limit in cycles, 0 disables
   * - ``BCAST[c]``
     - [0]
     - enable
     - Channel enabled
   * - ``BCAST[c]``
     - [15:8]
     - rate
     - Minimum spacing of new messages in units of 64 cycles
   * - ``BCAST[c]``
     - [25:16]
     - mask
     - Ports on the channel
   * - ``VN_MAP[8p+v]``
     - [5:0]
     - vn
     - VN of <p,v>, reset v
   * - ``VN_MAP[8p+v]``
     - [8]
     - valid
     - <p,v> is mapped, reset 1
   * - ``ROUTE[a]``
     - [9:0]
     - ports
     - Output port set
   * - ``ROUTE[a]``
     - [13:12]
     - mode
     - 0 single, 1 multicast, 2 group adaptive, 3 illegal
   * - ``ROUTE[a]``
     - [25:16]
     - del
     - Header-deletion mask
   * - ``VN_INV[64p+n]``
     - [2:0]
     - vc
     - VC of port p in VN n, reset n for n below 8
   * - ``VN_INV[64p+n]``
     - [8]
     - valid
     - Port p has a VC in VN n, reset 1 for n below 8

After reset every VC v of every port is in VN v, so path-addressed traffic and
in-band configuration work before any write.

Tables and commit
-----------------

``PORT_CTRL``, ``TIMEOUT``, ``BCAST``, ``VN_MAP`` (with its inverse) and
``ROUTE`` each have a shadow copy and a live copy. Reads return the shadow
entry and writes change only the shadow entry. The datapath uses only the live
copy. Each shadow entry has a written bit, which a write sets. A commit copies
every shadow entry whose written bit is set to the live copy in one cycle,
clears the written bits and increments ``COMMIT_CNT``. Entries not written
since the last commit keep their live value, so an upset in an unwritten
shadow entry never reaches the live table. A ``VN_MAP`` write sets the written
bit of the inverse entries it changes. ``MCAST_WAIT``, ``TIME_CHAN`` and
``BC_QUIET`` are not shadowed and take effect at once.

Every live entry carries even parity over its fields, computed when it is
committed. A ``TIMEOUT`` entry of a port holds two registers, each with its own
parity. A lookup that meets a live ``VN_MAP``, ``VN_INV`` or ``ROUTE`` entry with
bad parity treats it as invalid. ``TIMEOUT``, ``PORT_CTRL`` and ``BCAST``
entries are used as they stand until the scrubber repairs them.

A background scrubber checks one live entry per cycle, in the order of the
register map (``PORT_CTRL``, ``TIMEOUT``, ``BCAST``, ``VN_MAP``, ``ROUTE`` from
address 32, ``VN_INV``), so a walk of all 1,006 entries takes 1,006 cycles. A
check that a commit overtakes is repeated. An entry with bad parity is
restored from its shadow entry when that entry has no uncommitted write, and
cleared to zero otherwise. A cleared entry is invalid in the sense of its
table, as listed below.

* ``VN_MAP`` and ``VN_INV``: not valid.
* ``ROUTE``: empty port set.
* ``TIMEOUT``: timer disabled.
* ``PORT_CTRL``: port disabled, share limit 0.
* ``BCAST``: channel disabled.

Either repair sets ``ERROR.SCRUB``, raises the error interrupt and loads
``SCRUB_INFO``. An upset live entry is therefore repaired within two walks
(2,012 cycles) unless commits follow each other without a break. A cleared
``VN_MAP`` or ``VN_INV`` entry leaves the other table naming it until the
next commit, which loads the written shadow entries.

Table rules
-----------

A write to a table window with ``pstrb`` other than 4'hF is rejected. The
value rules are given in the following table, and a write that breaks one is
rejected and leaves both copies unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Window
     - Rule
   * - ``PORT_CTRL``
     - A share limit above 112 is illegal.
   * - ``ROUTE``
     - Mode 3 is illegal. Single mode with two or more ports is illegal. A
       deletion bit outside the port set is illegal. A port set of zero in
       modes 0 to 2 is legal and leaves the entry invalid.
   * - ``VN_MAP``
     - A write of <p,v> with valid 1 and VN n is rejected when another VC of
       port p is valid in VN n in the shadow table. Rewriting an entry with
       its current value is accepted.

An accepted ``VN_MAP`` write of <p,v> updates the shadow inverse in the same
write. The old VN of <p,v>, if it was valid, loses its VC on port p, and VN n
of port p gets VC v. A write with valid 0 unmaps <p,v> and clears its inverse
entry.

In-band configuration
---------------------

A packet with path address 0 reaches the in-band engine with its address byte
deleted. The engine serves port 0 as a codec would, with credits, and takes
one command packet at a time from the VCs of port 0 in round-robin order. The
command packet has the layout given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Bytes
     - Content
   * - 0
     - Reply path length N, 0 to 16
   * - 1 to N
     - Reply path, sent back as the first bytes of the reply
   * - N+1 onwards
     - Commands of 8 bytes each, then the end marker

A command has the fields given in the following table. Multi-byte fields are
little-endian.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Command byte
     - Content
   * - 0
     - Opcode: 1 read, 2 write
   * - 1
     - 0
   * - 2 to 3
     - Register byte address
   * - 4 to 7
     - Write data, ignored for a read

The packet as received by the engine may be at most 64 words long, end marker
included. The commands are executed only after a good EOP, in order, as APB
accesses with ``pstrb`` 4'hF would be, with the same effects and rejections.
The reply then has the layout given in the following table and is followed by
EOP.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Reply bytes
     - Content
   * - 0 to N-1
     - Reply path
   * - 8k+N to 8k+N+7
     - Result of command k: opcode, status (0 done, 1 rejected), address
       (2 bytes), data (4 bytes, read data or 0 for a write)

A command with another opcode or a nonzero byte 1 is not executed and is
answered with status 1. A read that is rejected, or not executed, returns
data 0. The reply enters port 0's receive side on the VC on which the command
left port 0, so it travels in the command's VN, and it is routed by its first
byte like any other packet. A packet with N = 0 and no command would have an
empty reply, so it gets none, and it is not an error.

The engine is the codec of port 0, and its ``link_up`` is high whenever the
block is out of reset. Port 0 is therefore up while the live
``PORT_CTRL[0].enable`` is set and the port is not flushed. While a VC waits
for its turn the engine gives it one credit, so its first word is held in the
engine, and the VCs whose first word has arrived are served in round-robin
order. The VC being served holds up to two credits until its packet has
ended, words past the 64th included. When port 0 goes down, the engine drops
the command packet it is receiving and the reply it has not finished sending.
A packet that had ended whole is still executed. Neither case is counted as
an in-band error.

Statistics and Interrupts
=========================

Counters
--------

The counters are 32-bit, read-only and wrap. Counter
i is at 0x2000 + 4i, with indices as given in the following table (p is the
port, v the VC).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Index i
     - Counts
   * - 8p + v
     - Packets received on input <p,v>
   * - 80 + 8p + v
     - Packets received on input <p,v> that end with EEP
   * - 160 + 8p + v
     - Packets sent on output <p,v>
   * - 240 + 8p + v
     - Packets sent on output <p,v> that end with EEP
   * - 320 + 8p + v
     - Packets spilled at input <p,v>
   * - 400 + 6p
     - Framing errors on port p
   * - 401 + 6p
     - Credit errors on port p
   * - 402 + 6p
     - Corrected ECC errors in port p's buffer
   * - 403 + 6p
     - Uncorrectable ECC errors in port p's buffer
   * - 404 + 6p
     - Routing errors of packets received on port p
   * - 405 + 6p
     - In-band errors (port 0 only)
   * - 460 + 2p
     - Broadcast messages from port p dropped at step 1 or 3 of the
       forwarding rule
   * - 461 + 2p
     - Broadcast messages dropped for a full output buffer of port p (0 for
       port 0)

A packet is received when its end marker is accepted, spilled packets
included. Packets that the router ends itself with EEP are counted as received
and as EEP, and a discarded empty packet is not. A packet is sent when its end
marker leaves on the output VC, an owed EEP included. An end marker on the
transmit pins in the cycle ``link_up`` falls is void at the codec and is not
counted.

A counter read that completes in cycle r returns every event counted in cycle
r-4 or earlier. It holds ``pready`` low for four cycles, or for up to eight
when an in-band access is already waiting for an answer from the statistics
unit. After reset the counters are cleared by a walk of 480 cycles, during
which a counter read waits with ``pready`` low.

Interrupts
----------

``irq`` is high in every cycle that follows one in which an ``IRQ_STATUS``
bit and its ``IRQ_MASK`` bit are both set. A status bit is set by its event
whatever the mask, and it holds 1 from the cycle after the one given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 8 12 44 36

   * - Bit
     - Name
     - Set when
     - Holds 1 from the cycle after
   * - 0
     - error
     - An ``ERROR`` bit goes from 0 to 1, or the scrubber repairs an entry,
       or an in-band packet is refused
     - The ``ERROR`` bit is set, or set again by a repair or refusal
   * - 1
     - babble
     - A ``BABBLE`` bit is set
     - The ``BABBLE`` bit is set
   * - 2
     - ecc
     - An ECC error is corrected or found uncorrectable
     - The error is counted
   * - 3
     - route
     - A routing error is counted
     - The error is counted
   * - 4
     - spill
     - A packet is counted as spilled
     - The spill is counted
   * - 5
     - time
     - A time message is latched
     - ``time_strobe`` is high
   * - 6
     - bc_rx
     - A broadcast message is delivered to port 0
     - ``BC_RX0`` to ``BC_RX2`` are loaded

A broadcast message that arrives in cycle t (section `Forwarding`_) therefore
sets the babble bit from cycle t+3 and the time and bc_rx bits from cycle t+4.
A read of ``IRQ_STATUS`` or ``IRQ_MASK`` returns the value held in the cycle
before the read completes.

Reset
=====

``rst_n`` resets all control state of the single clock domain: every register
and table returns to its reset value, every buffer is empty, every credit
count is zero, and every counter is zero. While reset is asserted, and until
the free lists and tables hold their initial values after release,
``port_ready`` is low and no ``rx_credit`` pulse, ``tx_valid``,
``bc_rx_ready``, ``bc_tx_valid`` or ``pready`` is driven. No APB transfer is
accepted while ``pready`` is low, and the first access after reset ends
completes normally. An access phase held through reset completes, with
``pready`` high, in the third cycle after the one in which ``rst_n`` rises. A
reset with ``link_up`` high is seen by the codec through ``port_ready``
falling and is handled as in section `Link state`_. Reset is the only way to
return the configuration to its reset values. Link down, disable and flush act
on the datapath of one port and leave the configuration unchanged.

Error Cases
===========

Every error case and its outcome are listed in the following table. After a
framing or credit error the VC discards its input up to and including the
packet's end marker, which may be in the faulty word itself, so the rest of
the packet is never routed as a new packet. Discarded words still need
credits and are not checked for framing.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Case
     - Outcome
     - Counted
   * - Framing error in a word (unknown control value, FILL before the end
       marker, a data byte after the end marker or after FILL, a non-last
       word not full of data)
     - The packet ends in that word. With f the first byte of the word that
       is not a data byte, bytes 0 to f-1 are kept, byte f becomes EEP and
       FILL follows.
     - Framing
   * - Empty packet (end marker at byte 0 of a packet's first word),
       including a framing error with f = 0 in a first word
     - Discarded
     - Framing
   * - Word on a VC without credit
     - Word dropped. An open packet on the VC is ended with a word holding
       EEP at byte 0 in the VC's reserve word.
     - Credit
   * - Invalid path address (10 to 31)
     - Packet spilled
     - Routing, spill
   * - Empty port set or bad parity in the ``ROUTE`` entry
     - Packet spilled
     - Routing, spill
   * - Input VC unmapped (``VN_MAP.valid`` 0)
     - Packet spilled
     - Routing, spill
   * - No VC in the packet's VN on a port of its route
     - Single mode, path or multicast, spilled. Group adaptive, the port is
       skipped, and the packet is spilled when no port is left.
     - Routing, spill
   * - Destination port down when the packet is looked up
     - Single mode or path, spilled. Multicast, that branch dropped and the
       packet spilled when no branch is left. Group adaptive, the port is
       skipped, and the packet is spilled when no port is left.
     - Routing, spill, except a multicast that keeps a branch: none
   * - Source-stall or sink-stall timeout
     - Branches closed with an owed EEP, rest spilled (section `Timers`_)
     - Spill
   * - Single-bit error in a buffered word
     - Corrected
     - ECC corrected
   * - Double-bit error in a buffered word
     - The word is replaced by a word holding EEP at byte 0 on every branch
       and the rest of the packet is not sent on those branches
     - ECC uncorrectable, spill
   * - Buffer integrity error
     - ``ERROR.INTEGRITY``, port flushed (section `Port disable and flush`_)
     - none
   * - Live table entry with bad parity found by the scrubber
     - Restored or cleared, ``ERROR.SCRUB``, ``SCRUB_INFO``
     - ``SCRUB_INFO.count``
   * - In-band packet that ends with EEP, exceeds 64 words, has N above 16,
       ends before or inside its reply path or ends in a partial command
     - Nothing executed, no reply, ``ERROR.INBAND``
     - In-band
   * - APB access to an unmapped address, or write to a read-only register
       or window
     - ``pslverr``, no effect, ``ERROR.ADDR``, ``ERROR_ADDR``
     - none
   * - Table write with ``pstrb`` other than 4'hF
     - ``pslverr``, no effect, ``ERROR.STROBE``, ``ERROR_ADDR``
     - none
   * - ``ROUTE`` or ``PORT_CTRL`` write breaking a rule of section
       `Table rules`_
     - ``pslverr``, no effect, ``ERROR.ROUTE``, ``ERROR_ADDR``
     - none
   * - ``VN_MAP`` write breaking the one-VC-per-VN rule
     - ``pslverr``, no effect, ``ERROR.VN_MAP``, ``ERROR_ADDR``
     - none
   * - Broadcast message dropped at step 1 or 3 of the forwarding rule
     - Dropped (section `Forwarding`_)
     - Broadcast drop
   * - Broadcast repeat
     - Dropped (section `Forwarding`_)
     - none
   * - Broadcast message for a full output buffer
     - Dropped for that port
     - Broadcast full

When one access breaks several rules, the address check comes first, then
the strobe check, then the value rules, and only the first is reported.

Contention
==========

Where two requests meet on one address or resource, the outcome is as given
in the following table. Where the order is free, the testbench must accept
every order.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests that meet
     - Outcome
   * - Two inputs on one output VC
     - Round robin over input ports per output VC, the pointer moving only
       on acceptance
   * - Several output VCs on one output port, or several VCs of one input
       port
     - One word per cycle, order between VCs free, order within a VC kept
   * - More than two packet heads waiting for a lookup
     - Two lookups per cycle, order free
   * - Two group-adaptive ports freeing in the same cycle
     - The first free port after the input VC's pointer is taken and the
       pointer moves past it, so the ports are used in turn
   * - Two multicasts with overlapping port sets arriving together
     - Each takes all its branches or none. Which one takes a shared output
       VC first is free, both are delivered whole, and neither waits
       longer than the bound of section `Multicast`_.
   * - Unicast and a reserving multicast on one output VC
     - The reserved output VC grants only the multicast
   * - Commit while a lookup is in flight
     - The result carries the commit count, and a stale result is looked up
       again with the new tables
   * - Commit or ``VN_MAP`` remap while a wormhole is open
     - The open packet keeps its connection to its end, and the next packet
       is routed with the new tables
   * - Commit while a multicast holds a reservation
     - The reservation is discarded, the multicast is looked up again with
       the new tables and its ``MCAST_WAIT`` count restarts
   * - APB and in-band access to one entry or register in the same cycle
     - The APB access is served first and the in-band access in the cycle
       after the APB access completes, and both take effect. An APB
       ``COMMIT`` therefore does not include an in-band write of the same
       cycle. When an APB and an in-band rejection complete in one cycle,
       ``ERROR_ADDR`` holds the in-band address.
   * - Timer expiry and a grant on the same branch in one cycle
     - Free. The branch either carries the word or is closed with EEP.
   * - Source-stall and sink-stall expiry on one branch in one cycle
     - The branch is closed once and owes one EEP
   * - Sink-stall expiry on a branch that has just ended by its tail, a
       source-stall or flush abort or its port going down
     - The expiry closes nothing and owes no EEP. The output VC's sink timer
       starts again, so its next owner is timed from its own first stalled
       cycle.
   * - Source-stall or flush abort of a multicast whose tail has just left
       on some branches
     - Only the branches that have not sent the tail are closed, each with
       one EEP
   * - Sink-stall expiry of an owed second word and a source-stall or flush
       abort of the output VC's new owner in one cycle
     - Both packets are closed, and the output VC owes two EEPs
   * - Sink-stall expiry of a packet that holds its output VC while it waits
       behind the current packet of its input VC, up to the cycle in which
       it becomes current
     - That branch alone is closed, once, with one EEP, and the packet goes
       on with its other branches
   * - Event setting an RW1C bit (``ERROR``, ``IRQ_STATUS``, ``BABBLE``) and
       a write clearing it in one cycle
     - The bit stays set
   * - Counter event and a read of that counter
     - A read that completes in cycle r returns the events counted up to
       cycle r-4 (section `Counters`_)
   * - Broadcast messages offered on several ports in one cycle
     - One message is taken per cycle, port 0 first and then ports 1 to 9 in
       round robin. The later message sees the state left by the earlier
       one, and each output sends them in the order taken.
   * - Link down and integrity flush on one port together
     - One flush with the actions of section `Link state`_

Performance
===========

Latency
-------

Cycle 0 is the cycle in which the first word of a packet is valid on the
receive pins, with the switch unloaded. The first word out is valid on the
transmit pins no later than given in the following table, unicast or
multicast, on every branch.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Branch
     - First word out
   * - Without header deletion
     - Cycle 9
   * - With header deletion, second word received in cycle 1
     - Cycle 10
   * - With header deletion, one-word packet
     - Cycle 10

The target is the first word out within 10 cycles of the first word in.

Targets
-------

The targets are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Requirement
   * - Throughput
     - All eight link ports are offered 5.0 Gbit/s, with uniform
       destinations across eight VNs, packet sizes drawn uniformly from 16 to
       2,048 bytes and codecs that never stall. Every output delivers at
       least 99% of its offered load over 200,000 cycles, with no buffer
       overflow.
   * - Isolation
     - With one VN's sink stalled permanently, the throughput of every other
       VN changes by less than 1%.
   * - Latency
     - First word out within 10 cycles of the first word in, unloaded,
       unicast or multicast.
   * - Release
     - A stalled wormhole is released within its timeout plus 16 cycles.

Measurement of throughput and isolation
---------------------------------------

Offered load is measured open-loop. Each link port's source stands for the
far end of the link and the codec's VC buffers. Its words arrive at 5.0 Gbit/s
(1.628 line slots per cycle, a word taking two slots or one when its end
marker is in bytes 0 to 3) on the source's own schedule, whatever the router
accepts, and wait in per-VC queues without a size limit. The codec sends the
words that have arrived as its credits allow, one word per cycle. Every packet
is drawn when its first word arrives, from a generator of the source's own
that is seeded by the run's seed and the port, so the traffic of a port
depends on nothing else.

The window is 200,000 cycles after 10,000 cycles of warm-up. The figures
are defined in the following table, counted in words.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Figure
     - Definition
   * - Offered load of an output
     - Words that arrived at all sources in the window for packets to that
       output
   * - Delivered load of an output
     - Words the output sent in the window
   * - Accepted share of a source
     - Words the source's codec sent in the window over the words that
       arrived at the source in the window
   * - Source queue peak
     - Largest number of words that had arrived and were not yet sent, per
       VC of each source

A backlog that grows in the source queues is counted as undelivered. The
throughput target is met when every output delivers at least 99% of its
offered load and every source has at least 99% of its words accepted, with
packet sizes drawn uniformly from 16 to 2,048 bytes, destinations and VCs
drawn uniformly over the eight link ports and the eight VNs (VC v carries VN
v), codecs that never stall and no credit error.

Isolation is measured over the same traffic in two phases, each started from
reset with the same seed, so both phases see the same packets in the same
cycles. The first phase has every sink free, and in the second the codec of
port 1 returns no credit on VC 0 (VN 0). The change of a VN is the
difference of the words it delivered in the window over all outputs, taken
relative to the free phase. With no sink stalled in either phase every VN
changes by exactly 0.

The smallest packet at line rate is measured with the same sources, each link
port sending packets of one size to the next link port on its VCs in turn.
A size holds line rate when every source has at least 99% of its words
accepted over a window of 5,000 cycles.

Smallest packet at line rate
----------------------------

A link at 5.0 Gbit/s carries 156.25 M 32-bit line slots per second, and a
packet of B bytes takes ceil((B+1)/4) of them. The router runs at 96 MHz, makes
two header lookups per cycle for the whole switch, and reads and writes one
word per cycle per input buffer. A packet takes ceil((B+1)/8) words in the
buffer, and on a deleting branch ceil(B/8) output slots, because the deleted
head takes none while a tail past byte 0 takes two. The hand-over of a VC
between packets costs no slot. The load of each resource with all eight link
ports at line rate is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Quantity
     - Formula
     - B = 23
     - B = 24
   * - Line slots per packet
     - ceil((B+1)/4)
     - 6
     - 7
   * - Packets per second per port
     - 156.25 M / slots
     - 26.04 M
     - 22.32 M
   * - Lookups per cycle, 8 ports (capacity 2)
     - 8 x rate / 96 M
     - 2.17
     - 1.86
   * - Buffer words per packet
     - ceil((B+1)/8)
     - 3
     - 4
   * - Buffer and output load, no deletion
     - rate x words / 96 M
     - 0.81
     - 0.93
   * - Output load with deletion
     - rate x ceil(B/8) / 96 M
     - 0.81
     - 0.70

Lookups bound the size. At 23 bytes eight ports need 2.17 lookups per cycle,
more than two. At 24 bytes they need 1.86, and no load exceeds 0.93 for any
size from 24 to 2,048 bytes. The smallest packet size at which all eight link
ports hold line rate together is therefore 24 bytes.
