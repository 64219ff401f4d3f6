================================
Benitoite feed handler interface
================================

bnt_feed is a market-data feed handler. It takes the A and B copies of an exchange feed from
two 100GbE receive MACs, parses every frame down to its MoldUDP64 header, keeps one copy of
every message, holds packets that arrive ahead of a gap until the other line fills it, asks a
retransmission server for what both lines lost, and gives the host one in-order stream of
records per channel. A gap that cannot be filled within its time and buffer limits is
reported by a gap record, and delivery goes on. The block does not depend on the bridge
(bnt_iocb). It has one clock, i_clk, at 425 MHz, and one synchronous active-low reset,
i_rst_n. The microarchitecture is described in the Benitoite feed handler architecture
document.

Terms
=====

A channel is one feed: a multicast destination address and UDP port, one MoldUDP64 session
and one sequence space. There are NUM_CH = 32 channels, numbered 0 to 31. Sequence numbers are
64 bits wide. A MoldUDP64 downstream packet carries the sequence number S of its first
message and a message count. For a data packet (count 1 to 65,534) N = S + count is the
sequence number after its last message. A packet with count 0 is a heartbeat and a packet
with count 65,535 (0xFFFF) marks the end of the session. In both, S is the next sequence
number that the server will send, and N = S.

Each channel keeps an expected sequence number E, the first message not yet delivered. Each
line keeps, per channel, its furthest end L (L_A and L_B), the largest N (or S for a heartbeat
or end packet) that the line has delivered for the channel. A line is past E when its L is
above E.

A cell is 64 bytes of the packet buffer. The buffer has one bank of 512 cells per line, in two
sub-banks of 256 cells. A data packet with P payload bytes takes k = ceil(P / 64) cells, none
when P = 0. Heartbeat and end packets take no cells.

Ports
=====

.. list-table:: Ports
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - i_clk
     - in
     - 1
     - clock, 425 MHz
   * - i_rst_n
     - in
     - 1
     - synchronous reset, active low
   * - i_rxa_tvalid
     - in
     - 1
     - line A beat valid. Line A has no ready, and every beat is taken.
   * - i_rxa_tdata
     - in
     - 512
     - line A data, byte i in bits [8i+7:8i]
   * - i_rxa_tkeep
     - in
     - 64
     - line A byte enables, contiguous from byte 0, all ones except on the last beat
   * - i_rxa_tlast
     - in
     - 1
     - last beat of a frame
   * - i_rxa_tuser
     - in
     - 1
     - with tlast, the MAC found the frame bad
   * - i_rxb_tvalid, i_rxb_tdata, i_rxb_tkeep, i_rxb_tlast, i_rxb_tuser
     - in
     -
     - line B, as line A
   * - o_tx_tvalid
     - out
     - 1
     - request frame valid
   * - i_tx_tready
     - in
     - 1
     - request frame taken
   * - o_tx_tdata
     - out
     - 512
     - request frame, one beat
   * - o_tx_tkeep
     - out
     - 64
     - request frame byte enables (62 bytes)
   * - o_tx_tlast
     - out
     - 1
     - high with every request beat
   * - o_rec_tvalid
     - out
     - 1
     - record beat valid
   * - i_rec_tready
     - in
     - 1
     - record beat taken
   * - o_rec_tdata
     - out
     - 512
     - record beat
   * - o_rec_tkeep
     - out
     - 64
     - record byte enables
   * - o_rec_tlast
     - out
     - 1
     - last beat of a record
   * - i_psel, i_penable, i_pwrite, i_paddr[11:0], i_pwdata[31:0], i_pstrb[3:0], i_pprot[2:0]
     - in
     -
     - APB requester signals
   * - o_pready, o_prdata[31:0], o_pslverr
     - out
     -
     - APB completer signals
   * - o_irq
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set

The receive streams carry frames with the FCS removed. The transmit and record streams follow
AXI4-Stream: a beat is taken in a cycle with valid and ready high, and valid, data, keep and
last are held until then.

Input contract
--------------

Each line carries at most 100 Gb/s at the wire. A frame of F bytes, as presented with the FCS
removed, takes F + 24 bytes of wire time with its FCS, preamble and inter-frame gap, which is
(F + 24) x 0.034 cycles at 425 MHz (0.034 = 8 x 425 / 100,000). For any two frames i < j of a
line, the first beat of frame j is presented at least floor(W) cycles after the first beat of
frame i, where W is the sum of (F_m + 24) x 0.034 over the frames i <= m < j. A frame shorter
than 60 bytes takes the wire time of 60 bytes, (60 + 24) x 0.034 = 2.86 cycles, and is checked
like any other. A 1,500-byte IPv4 packet with a tag, 1,518 bytes, takes 52.4 cycles. The beats
of a frame may be separated by cycles with tvalid low. A line that breaks the contract can lose
frames at admission, and each such loss is counted.

Frames
======

Taken frames
------------

Every multi-byte field of a frame is in network order. A frame is taken by the parser when it
has, from byte 0:

.. list-table:: Downstream frame
   :header-rows: 1
   :widths: 20 16 64

   * - Bytes
     - Field
     - Rule
   * - 0 to 11
     - MAC addresses
     - not checked
   * - 12 to 13
     - EtherType
     - 0x0800, or 0x8100 followed by a 2-byte tag and then 0x0800 at bytes 16 to 17. The
       IPv4 header starts at H = 14, or 18 with the tag.
   * - H
     - version, IHL
     - version 4, IHL 5 to 15. The header has 4 x IHL bytes, options included.
   * - H + 2 to H + 3
     - total length T
     - T <= 1500 and T >= 4 x IHL + 28. The frame has at least H + T bytes. Bytes past
       H + T are padding and are ignored.
   * - H + 6 to H + 7
     - flags, fragment offset
     - MF clear and offset 0
   * - H + 9
     - protocol
     - 17 (UDP)
   * - H + 10 to H + 11
     - header checksum
     - the ones' complement sum of the 4 x IHL header bytes is 0xFFFF
   * - H + 12 to H + 19
     - source, destination address
     - used for the channel match
   * - U = H + 4 x IHL
     - UDP source port, destination port
     - used for the channel match
   * - U + 4 to U + 5
     - UDP length
     - equal to T - 4 x IHL. The UDP checksum is not checked.
   * - M = U + 8 to M + 9
     - session
     - 10 bytes
   * - M + 10 to M + 17
     - sequence number S
     -
   * - M + 18 to M + 19
     - message count
     - 0 heartbeat, 0xFFFF end of session, otherwise data
   * - M + 20 onwards
     - message blocks
     - P = T - 4 x IHL - 28 payload bytes, kept as they are. The block never walks the
       message blocks: the host does, with the message count of the record.

Channel match
-------------

A feed packet belongs to channel c when its destination address is CH_GROUP_IP(c) and its
destination port is CH_GROUP_PORT(c). A retransmission belongs to channel c when its destination
address and port are OWN_IP and OWN_PORT, and its source address and port are CH_SERVER_IP(c)
and CH_SERVER_PORT(c). Only channels whose mode takes frames (armed, run, wait or recover)
match. Where several channels match, as a feed or as a retransmission, the lowest numbered one
is taken, and the frame is a retransmission only when that channel matched by its server address
and port alone. A retransmission can arrive on either line.

A frame of a matched channel must carry the channel's session: the programmed one, or the
learned one once it has been learned. A channel that learns its session takes any session
while it is armed.

Request frame
-------------

A retransmission request is one beat of 62 bytes (o_tx_tkeep has bits 0 to 61 set).

.. list-table:: Request frame
   :header-rows: 1
   :widths: 16 30 54

   * - Bytes
     - Field
     - Value
   * - 0 to 5
     - destination MAC
     - GW_MAC
   * - 6 to 11
     - source MAC
     - OWN_MAC
   * - 12 to 13
     - EtherType
     - 0x0800
   * - 14 to 15
     - version, IHL, DSCP
     - 0x4500
   * - 16 to 17
     - total length
     - 48
   * - 18 to 19
     - identification
     - 0
   * - 20 to 21
     - flags, fragment offset
     - 0x4000 (don't fragment)
   * - 22
     - TTL
     - 64
   * - 23
     - protocol
     - 17
   * - 24 to 25
     - header checksum
     - the ones' complement of the ones' complement sum of bytes 14 to 33, with this
       field taken as 0
   * - 26 to 29
     - source address
     - OWN_IP
   * - 30 to 33
     - destination address
     - CH_SERVER_IP of the channel
   * - 34 to 35
     - UDP source port
     - OWN_PORT
   * - 36 to 37
     - UDP destination port
     - CH_SERVER_PORT of the channel
   * - 38 to 39
     - UDP length
     - 28
   * - 40 to 41
     - UDP checksum
     - 0 (none)
   * - 42 to 51
     - session
     - the channel's session, programmed or learned
   * - 52 to 59
     - sequence number
     - the first message asked for (E)
   * - 60 to 61
     - message count
     - the messages asked for
   * - 62 to 63
     - (not valid)
     - 0

Records
=======

Every record starts with one 64-byte header beat. A data record then carries the packet's
payload, the P bytes of its message blocks as they arrived, from the next beat on: ceil(P /
64) beats, every byte valid but on the last, whose o_rec_tkeep has the low (P mod 64) bits set
(all bits where P is a multiple of 64). Gap and end records, and a data record with P = 0,
are the header beat alone. The header beat has o_rec_tkeep all ones, and o_rec_tlast is high
on the last beat of a record.

Header fields are little endian, except the session, which is in the order of the frame.

.. list-table:: Record header
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Contents
   * - 0
     - type
     - 1 data, 2 gap, 3 end
   * - 1
     - channel
     - 0 to 31
   * - 2
     - source
     - data: 0 line A, 1 line B, 2 retransmission received on line A, 3 on line B. Gap
       and end: 0.
   * - 3
     - reserved
     - 0
   * - 4 to 5
     - count
     - data: the packet's message count. Gap and end: 0.
   * - 6 to 7
     - skip
     - data: the leading messages of the packet that were delivered before (E - S at the
       decision). Gap and end: 0.
   * - 8 to 15
     - sequence number
     - data: the packet's S. Gap: the first lost message. End: the session's end (the S of
       its end packet).
   * - 16 to 17
     - payload bytes
     - data: P. Gap and end: 0.
   * - 18 to 23
     - reserved
     - 0
   * - 24 to 31
     - first lost
     - gap: the first lost message (E). Otherwise 0.
   * - 32 to 39
     - lost count
     - gap: the lost messages (G - E). Otherwise 0.
   * - 40 to 49
     - session
     - the channel's session
   * - 50 to 63
     - reserved
     - 0

The messages of a data record with sequence numbers S + skip to N - 1 are new. Records of one
channel leave in sequence order. The data and gap records of a channel tile its sequence space
from the E at which it started: the new messages of each record start where the previous
record ended, and no message is in two records. An end record follows the last record of the
session.

Sequencing
==========

Channel modes
-------------

.. list-table:: Channel modes
   :header-rows: 1
   :widths: 14 8 78

   * - Mode
     - Code
     - Meaning
   * - OFF
     - 0
     - takes no frames. Held packets of the channel are being drained.
   * - ARMED
     - 1
     - enabled with session learning, waiting for the first packet
   * - RUN
     - 2
     - no gap at E
   * - WAIT
     - 3
     - exactly one line is past E, and the skew window runs
   * - RECOVER
     - 4
     - a retransmission request for the gap at E is outstanding, and the timeout runs
   * - ENDED
     - 5
     - the end record has been sent, and the channel takes no frames

Setting CH_CTRL.ENABLE of a channel in mode OFF with no held packet arms it. With CH_CTRL.LEARN
set, the channel goes to ARMED, and its first taken packet (data, heartbeat or end) sets the
session and E = S, and is then decided as in RUN. Without LEARN the channel goes to RUN with the
programmed session and E = CH_START. L_A and L_B start at the new E. While held packets of a
channel turned off remain, ENABLE waits and the channel arms once they are freed. Clearing
ENABLE puts the channel in OFF from any mode, frees every held packet of it (counted as DRAIN),
and clears its pending re-examination, its retry count and its stored session end. A channel in
ENDED is armed again by clearing ENABLE and then setting it.

Decisions
---------

The sequencer decides one event a cycle: an arrival from line A, an arrival from line B, a
re-examination of a channel, or a timer expiry, picked in round robin among the sources that
are ready. For a data packet (S, N) from line l of a channel in RUN, WAIT or RECOVER:

.. list-table:: Data packet decisions
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Action
   * - N <= E
     - duplicate: the packet is dropped (DUPLICATE)
   * - S <= E < N
     - forwarded as a data record with skip = E - S, and E = N
   * - S > E
     - held at the tail of the list of (channel, l), and the gap rules apply. A
       retransmission is dropped instead (DUPLICATE).

Every taken packet of a line raises that line's L for the channel to N, or to S for a heartbeat
or end packet. A retransmission is decided by the same table in RUN, WAIT and RECOVER, but it
never raises L and is never held. Heartbeat and end packets are never held or forwarded
(CONTROL). An end packet also stores the session's end, its S. Once E reaches the session's end,
by whichever decision moves E there, an end record is sent after the record that moved E, at
the channel's next re-examination, and the channel goes to ENDED. Packets of the channel decided
in between are decided as in RUN. An end packet decided when E already equals its S sends the end
record at once. A retransmission with count 0 or 0xFFFF is counted as CONTROL and has no other
effect. A retransmission that reaches a channel in ARMED is dropped (DUPLICATE) and sets neither
the session nor E.

A line delivers one channel's packets in order, so each list is in sequence order and a line
that is past E can no longer fill the gap that starts at E. When E moves while the channel has
held packets, has a line past the new E or has a stored session end, a re-examination of the
channel is made pending, so a gap that is definite right after a forward is requested at the
next event of the channel. A re-examination handles one list
head per event, line A's head when it starts at or below E and line B's otherwise. It frees a
head that ends at or below E (DUPLICATE) or forwards a head that covers E, and the
re-examination stays pending. The re-examination that finds every remaining head starting above
E ends it and applies the gap rules in the same event. Re-examinations go on in ENDED, where
they free every packet still held (DUPLICATE). No gap decision is taken for a channel while its
re-examination is pending.

Gap rules
---------

A channel in RUN, WAIT or RECOVER with no re-examination pending has a gap at E while a line is
past E, and is in RUN while no line is. The gap's end G is the smallest first sequence number
that a line past E can still offer: the S of the line's held head, or the line's L where the
line holds nothing for the channel. A line not past E offers nothing. G is worked out afresh at
every gap decision (the first request, every repeat and the report), and G > E at each. An event
takes at most one gap decision, and the first of these rules that applies decides:

#. When the channel's held cells exceed CH_HOLD_LIMIT, the gap is reported, in RUN, WAIT or
   RECOVER and whether CH_CTRL.RETX is set or not.
#. In RECOVER the request stays outstanding. An advance of E that leaves a line past E keeps
   the channel in RECOVER with the retry count at 0, and the rest of the gap is asked for at
   the next timeout.
#. When exactly one line is past E, the channel is in WAIT and waits for the other line for
   SKEW_WINDOW cycles.
#. When both lines are past E, or the window ends, the gap is definite. With CH_CTRL.RETX
   set, a request for min(G - E, RETX_MAX_COUNT) messages from E is sent and the channel
   goes to RECOVER. With RETX clear the gap is reported.

In RECOVER the request is repeated after every RETX_TIMEOUT cycles without an advance of E, up
to RETX_RETRIES repeats, and the gap is reported at the timeout after the last. A report sends a
gap record for [E, G), and E becomes G. The channel then goes to WAIT, also from RECOVER, with
the window restarted and a re-examination pending, which leaves it in WAIT while a line is past
E and puts it in RUN otherwise. CH_STATUS can therefore show WAIT for a few cycles with no line
past E.

The skew window, the retransmission timeout and the retry count restart at every decision that
moves E: a data record from a line or a retransmission, a forwarded held head, or a gap record.
A hold or a heartbeat restarts none of them.

A packet that would be held while its line's hold store is full is dropped (OVF_HOLD). It still
raises its line's L, so its loss is handled as a gap.

Bounds
------

With records always ready, a gap opened at E (a line past E, and E not moving) ends by a data
or a gap record at E within SKEW_WINDOW + R x RETX_TIMEOUT + (R + 2) x W + V cycles, where R
is RETX_RETRIES + 1 when CH_CTRL.RETX is set and 0 when it is clear, W depends on the number
of channels and V on the re-examination that is pending when E stops:

W = 48 x (3 x NUM_CH + 14) + NUM_CH = 48 x 110 + 32 = 5,312 cycles at NUM_CH = 32

(962 cycles at NUM_CH = 2). A gap is decided by at most R + 1 timer expiries, the skew
window's and one at each RETX_TIMEOUT. W bounds the time from one expiry to its decision, and
from the last expiry to the header beat of the gap record that it pushes. The timer restarts
at the decision, so the waits of the R + 1 expiries add. An expiry that finds the
re-examination pending does nothing and waits once more, which is the extra W. W counts
records of at most MAX_CELLS + 1 = 24 beats, each sent within 48 cycles (24 beats at one a
cycle, and up to 24 cycles in which the buffer's reader waits for queued cell writes while it
reads the record's cells). The records that W allows for are these:

* 14 records ahead of the expiry when its timer runs out: 8 in the record queue, 4 in the
  sequencer's pipeline and output queue, one being sent, and one record's time for the
  pipeline from the expiry to the record stream.
* The events picked before the expiry. The timer source offers its channels in round robin,
  so at most NUM_CH - 1 other expiries are picked first, each pushing at most a gap record of
  one beat. The four event sources are picked in round robin among those with room for their
  pushes, so before each of these NUM_CH expiries at most one arrival of each line and one
  re-examination that can push a record are picked, each a record of up to 24 beats
  (3 x NUM_CH records). Events that push no record can be picked in between and add no beats.

No gap decision is taken while the channel's re-examination is pending, and the
re-examination handles one list head an event. Where the channel holds H heads at or below E
when E stops (H <= 2 x HOLD_DEPTH), the re-examination takes H + 1 events of the channel.
Each is picked after at most NUM_CH - 1 re-examinations of other channels and at most three
other events before each of them, and each pick takes at most 48 cycles, so

V = (H + 1) x 4 x NUM_CH x 48 cycles, at most 257 x 6,144 = 1,579,008 cycles at NUM_CH = 32,

and V = 0 where the channel holds no head at or below E when E stops.

Where the channel's held cells exceed CH_HOLD_LIMIT, the gap record is pushed by the
decision of the arrival that took them over the limit, or, where the channel's
re-examination is pending, by the event that ends the re-examination. Its header beat leaves
within 48 x (14 + 4 x ARR_DEPTH) + V = 2,208 + V cycles of that packet's last beat. This
allows for the 14 records above, for at most ARR_DEPTH arrivals of its line up to and
including it, before each of which at most three other events are picked, and for the
pending re-examination. The bound is for one E. A gap longer
than RETX_MAX_COUNT that the server answers in parts moves E at every answer, which restarts
the timeout and the retry count, so such a gap has a bound for each part and none for the
whole.

Skew
----

While one line runs D cycles ahead of the other, a packet lost on the leading line holds
every later packet of its channel on that line until the other line's copy is decided. D
counts from the leading copy's last beat to the decision of the filling copy. A channel whose
packets come every T cycles then holds D / T packets while one more is being received. They
must fit in the line's 128 hold descriptors, and their cells in the line's bank, where a
packet of k cells takes ceil(k/2) cells of one sub-bank and floor(k/2) of the other. If n such
packets fit, a skew of D = (n - 1) x T cycles is tolerated, provided that SKEW_WINDOW is at
least D and CH_HOLD_LIMIT at least the held cells. The table gives D for one channel that
fills its line at the input contract with no tag and no IPv4 options, so that
T = (P + 86) x 0.034, and for a channel at a quarter of that rate. Channels that hold packets
at the same time share the descriptors and cells of the line.

.. list-table:: Skew tolerated by one channel
   :header-rows: 1
   :widths: 28 8 10 10 24 20

   * - Payload P (bytes)
     - Cells k
     - T (cycles)
     - Packets n
     - Limited by
     - Skew D (cycles)
   * - 22 (one 20-byte message)
     - 1
     - 3.67
     - 128
     - descriptors
     - 466
   * - 66 (three 20-byte messages)
     - 2
     - 5.17
     - 128
     - descriptors
     - 656
   * - 256
     - 4
     - 11.63
     - 128
     - descriptors and cells
     - 1476
   * - 640
     - 10
     - 24.68
     - 51
     - cells
     - 1234
   * - 1452 (the largest)
     - 23
     - 52.29
     - 22
     - cells
     - 1098
   * - 22, at a quarter of the line
     - 1
     - 14.69
     - 128
     - descriptors
     - 1865

At the line arbitration target's largest skew of 425 cycles, a channel with one 20-byte
message per packet holds 425 / 3.67 = 116 packets and receives one more. The 11 descriptors
left cover 40 cycles between the filling copy's last beat and its decision.

Errors and outcomes
===================

Every frame that ends after the line is in sync ends in exactly one outcome, counted by the
counter of the line named in the table. A frame with several faults takes the first row that
applies. Bytes past the end of a frame read as zero for every check, so a frame cut inside its
headers takes the first row that its bytes meet with those zeros, and a frame cut after its
headers is ERR_LENGTH.

.. list-table:: Frame outcomes
   :header-rows: 1
   :widths: 50 18 32

   * - Condition
     - Counter
     - Outcome
   * - i_rx*_tuser with tlast
     - ERR_TUSER
     - dropped
   * - not IPv4 after at most one tag, or not UDP
     - ERR_PROTO
     - dropped
   * - IPv4 version, IHL or header checksum wrong
     - ERR_IPV4
     - dropped
   * - a fragment
     - ERR_FRAG
     - dropped
   * - T over 1500 or under 4 x IHL + 28, UDP length not T - 4 x IHL, or the frame shorter
       than H + T
     - ERR_LENGTH
     - dropped
   * - no channel matches, or the channel takes no frames
     - ERR_CHANNEL
     - dropped
   * - session differs from the channel's
     - ERR_SESSION
     - dropped
   * - data packet with N <= E, found at the header or by the sequencer, a retransmission
       outside the gap, a held packet freed by a re-examination, or a data packet decided
       after its channel ended
     - DUPLICATE
     - dropped
   * - no cells or no arrival slot for the frame (heartbeat and end packets need an arrival
       slot too)
     - OVF_CELLS
     - dropped, handled as a loss
   * - hold store of the line full
     - OVF_HOLD
     - dropped, handled as a loss
   * - channel turned off before the packet was decided, or held packet freed by turning the
       channel off
     - DRAIN
     - dropped
   * - heartbeat or end packet taken, also one decided after its channel ended
     - CONTROL
     - L raised, session end stored
   * - data packet forwarded
     - RECORD
     - data record

The early duplicate check at the header reads E with a delay of a few cycles. While a channel
runs, E only grows, so a stale E can let a duplicate through to the sequencer but never drops
a needed packet. After a channel is armed, the check is off for the channel until its new E is
visible to both lines.

Reset
=====

Reset clears every register and counter, turns every channel off, and frees every cell and hold
descriptor. From the first clock edge with i_rst_n low, o_pready, o_rec_tvalid and o_tx_tvalid
are low, so the block takes no APB access and sends no record or request. A frame in progress at
reset cannot be parsed from its middle, and the block cannot tell a frame's first beat from a
later one, so after reset each line discards every beat up to and including the first beat with
tlast, and counts one RESYNC at that tlast. The first frame after reset is therefore always
discarded, also one whose first beat comes in the first cycle after reset, and its loss is
handled like any other. Beats presented while i_rst_n is low are ignored. An APB access whose
setup phase falls in reset completes after reset with o_prdata 0 and has no effect. An access
whose setup phase is in the first cycle after reset completes normally and sees the reset values. A retransmission answer to a request sent before reset arrives at
a channel that is off and is counted as ERR_CHANNEL.

Where requests meet
===================

.. list-table:: Meeting requests
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two copies of one packet end in the same cycle
     - Both reach the sequencer. The first decided is forwarded and the other is a duplicate.
       Which line's copy is forwarded is free.
   * - A copy ends while the other copy is in the sequencer
     - The early check may pass it. The sequencer drops it as a duplicate.
   * - Two events of one channel are decided in consecutive cycles
     - The later event is decided on the state that the earlier one wrote, including a list
       head that it popped or pushed.
   * - An arrival and a re-examination of one channel are ready in the same cycle
     - The order is free. Each is decided against the E that the other left, and the records
       tile the sequence space either way.
   * - A timer expires in the cycle that a packet filling the gap arrives
     - The order is free. If the arrival is decided first, the gap is filled and the expiry
       has no effect. If the expiry is first, the gap is requested or reported, and the
       packet is then forwarded (E still at or above its S) or dropped as a duplicate. The
       records tile the sequence space either way.
   * - A timer expires, or the held cells pass CH_HOLD_LIMIT, while a re-examination of the
       channel is pending
     - No gap decision is taken until the re-examination has ended. If E moved, the window
       and the retry count restart. Otherwise the gap decision is taken then.
   * - The record queue is full while arrivals wait
     - An arrival that cannot push a record or a request does not wait for room for them: a
       duplicate (N <= E of a channel in RUN, WAIT or RECOVER), a data packet with S > E of
       such a channel whose re-examination is pending, a packet of an ENDED channel and an
       ARR_DROP. It waits only for room in its line's free queue. Every other event waits
       until the record, request and free pushes that it can make have room, so the line of
       an arrival that can push a record is held while the record queue is full.
   * - The first packets of an ARMED channel that learns its session arrive on both lines
       together
     - The packet decided first sets the session and E, and the other is decided against them
       (ERR_SESSION if its session differs). Which line's packet is first is free.
   * - An end packet arrives while a gap below its S is open
     - The end is stored. The end record follows the record that moves E to the end, which
       may be a data record from a line or a retransmission, a re-examined head or a gap
       record.
   * - Both lines deliver the end packet
     - Each is counted as CONTROL. The end stored is the S of the first one decided.
   * - A channel reaches ENDED while a frame of it is on its way
     - The frame is decided as after the end (DUPLICATE or CONTROL) or counted ERR_CHANNEL,
       which one is free. A frame whose first beat comes in the cycle of the end record's
       header beat or later is ERR_CHANNEL.
   * - A retransmission arrives after its gap was reported
     - N <= E, so it is dropped as a duplicate.
   * - A retransmission and a line's copy fill the same gap
     - The first decided is forwarded and the other is a duplicate.
   * - A retransmission covers only the start of the gap
     - It is forwarded with skip = E - S, and E becomes its N. The timeout and the retry
       count restart, and the rest of the gap stays open.
   * - A channel is turned off with packets held
     - The held packets are freed and counted as DRAIN. Arrivals decided after the change
       are counted as DRAIN. Frames that reach the parser after it see ERR_CHANNEL.
   * - A channel is armed while held packets of it remain
     - It arms once the last held packet is freed.
   * - A channel makes a request while its previous request still waits for i_tx_tready
     - The frame already on o_tx is held until it is taken. The new request replaces any
       other that waits, so at most the frame on the port and one newer request per channel
       wait.
   * - A waiting request's gap is filled, or its channel is turned off, before it is sent
     - The request is still sent. Its answers are dropped as duplicates, or as ERR_CHANNEL
       once the channel is off.
   * - CH_CTRL.RETX is cleared while the channel runs
     - A gap decided within 8 cycles of the write may still send a request, and a request
       already waiting is sent.
   * - Several channels have requests waiting
     - One request frame at a time, in round robin over the channels.
   * - The hold store is full
     - The packet that would be held is dropped (OVF_HOLD), whichever channels hold the
       descriptors, and its loss is handled as a gap.
   * - A sub-bank has too few cells
     - The frame is not admitted (OVF_CELLS), even where the other sub-bank has cells.
   * - A frame is admitted in the cycle that cells are freed or returned
     - Admission counts the cells free at the end of the previous cycle, so a frame can be
       refused (OVF_CELLS) in the cycle before the cells it needs come back.
   * - A cell is written and a record reads the same sub-bank in one cycle
     - The read goes ahead of queued writes to other cells and waits for a queued write to
       its own cell, so a record never carries a cell before its write. The order of the
       accesses is otherwise left to the buffer and is not seen at the ports.
   * - An APB write to a channel's settings, CH_CTRL included, within 8 cycles before a frame
       of it is matched
     - The frame sees the old or the new setting, which one is free. A frame of a channel
       being armed can therefore be counted ERR_CHANNEL.
   * - The receive pipeline and the sequencer count on one line counter in one cycle
     - Both are counted.
   * - CNT_CLR is written within two cycles of a counter event
     - Whether the event is counted after the clear is free.
   * - A write of 1 to an IRQ_STATUS bit in the cycle of the bit's event or in the next cycle
     - The bit is set after the write.

Registers
=========

The registers are on an APB slave with a 12-bit byte address and 32-bit data. Address bits [1:0]
are ignored. o_pready is high in every cycle outside reset, so every access completes in its
first access cycle. An access to an unmapped address, or a write to a read-only register,
completes with o_pslverr and has no effect. A read of an unmapped address returns 0. i_pstrb and
i_pprot are ignored, so a write changes the whole register. Reserved bits read 0 and ignore
writes.

MAC addresses, IPv4 addresses and sessions are held with the first byte of the frame in the
most significant bits.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 18 8 64

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x46440100
   * - 0x004
     - PARAM
     - RO
     - [7:0] NUM_CH (32), [23:8] cells per bank (512). Reads 0x00020020.
   * - 0x008
     - CTRL
     - RW
     - [1] CNT_CLR: writing 1 clears every counter and the held word; reads 0
   * - 0x00c
     - IRQ_STATUS
     - W1C
     - [0] GAP: a gap record was sent. [1] END: an end record was sent. [2] OVERFLOW: a
       frame was dropped as OVF_CELLS or OVF_HOLD. [3] ERROR: a frame was dropped with an
       ERR_* outcome. [4] DRAINED: a channel turned off freed its last held packet.
   * - 0x010
     - IRQ_ENABLE
     - RW
     - bits as IRQ_STATUS. o_irq is high while a bit is set in both IRQ_STATUS and
       IRQ_ENABLE.
   * - 0x014
     - OWN_MAC_LO
     - RW
     - bytes 2 to 5 of the block's MAC address
   * - 0x018
     - OWN_MAC_HI
     - RW
     - [15:0] bytes 0 to 1 of the block's MAC address
   * - 0x01c
     - OWN_IP
     - RW
     - the block's IPv4 address
   * - 0x020
     - OWN_PORT
     - RW
     - [15:0] the block's UDP port
   * - 0x024
     - GW_MAC_LO
     - RW
     - bytes 2 to 5 of the destination MAC of request frames
   * - 0x028
     - GW_MAC_HI
     - RW
     - [15:0] bytes 0 to 1 of the destination MAC of request frames
   * - 0x02c
     - SKEW_WINDOW
     - RW
     - [15:0] cycles that a channel waits for the other line
   * - 0x030
     - RETX_TIMEOUT
     - RW
     - [19:0] cycles before a request is repeated or the gap reported
   * - 0x034
     - RETX_LIMITS
     - RW
     - [3:0] RETX_RETRIES, repeats of a request. [31:16] RETX_MAX_COUNT, the most messages
       one request asks for. It reads back as written, and 0 acts as 1.
   * - 0x038
     - FREE_CELLS
     - RO
     - [9:0] free cells of bank A, [25:16] of bank B
   * - 0x03c
     - HOLD_FREE
     - RO
     - [7:0] free hold descriptors of line A, [23:16] of line B
   * - 0x100 + 8k
     - CNT_LO(k)
     - RO
     - counter k, bits [31:0]
   * - 0x104 + 8k
     - CNT_HI(k)
     - RO
     - the held word
   * - 0x800 + 64c
     - channel c
     - 
     - the channel table, below

ID and PARAM hold fixed values. FREE_CELLS and HOLD_FREE show live counts, which read 0x02000200
and 0x00800080 after reset. Every other register resets to 0. Counters k run from 0 to 39 and
channels c from 0 to 31. IRQ_STATUS bits are set by their events and cleared by writing 1. An
event is registered for a cycle before it sets its bit. o_irq is a register that follows
IRQ_STATUS and IRQ_ENABLE one cycle later.

.. list-table:: Channel table, offsets from 0x800 + 64c
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x00
     - CH_CTRL
     - RW
     - [0] ENABLE. [1] LEARN: take the session and E from the first packet. [2] RETX: ask the
       server for definite gaps.
   * - 0x04
     - CH_GROUP_IP
     - RW
     - destination address of the feed
   * - 0x08
     - CH_GROUP_PORT
     - RW
     - [15:0] destination port of the feed
   * - 0x0c
     - CH_SERVER_IP
     - RW
     - address of the retransmission server
   * - 0x10
     - CH_SERVER_PORT
     - RW
     - [15:0] port of the retransmission server
   * - 0x14
     - CH_HOLD_LIMIT
     - RW
     - [10:0] held cells above which a gap is reported. At 0, the reset value, a gap is
       reported as soon as a cell is held.
   * - 0x18
     - CH_SESSION0
     - RW
     - session bytes 0 to 3
   * - 0x1c
     - CH_SESSION1
     - RW
     - session bytes 4 to 7
   * - 0x20
     - CH_SESSION2
     - RW
     - [31:16] session bytes 8 to 9
   * - 0x24
     - CH_START_LO
     - RW
     - E on arming without LEARN, bits [31:0]
   * - 0x28
     - CH_START_HI
     - RW
     - bits [63:32]
   * - 0x30
     - CH_STATUS
     - RO
     - [2:0] mode. [4] draining: off with held packets. [5] session learned. [26:16] held
       cells.
   * - 0x34
     - CH_E_LO
     - RO
     - E, bits [31:0]
   * - 0x38
     - CH_E_HI
     - RO
     - E, bits [63:32]

Settings other than CH_CTRL are taken at arming (session, start) or read as frames arrive
(addresses, ports, hold limit). They should be changed only while the channel is off. A CH_CTRL
write shows in CH_STATUS within 8 cycles, except that an arming that waits for held packets to
be freed shows once they are.

Counters
--------

Counters are 64 bits wide and count from reset or the last CNT_CLR. A read of CNT_LO(k)
returns bits [31:0] of counter k and copies bits [63:32] into a held word shared by all
counters. A read of any CNT_HI returns the held word, so software reads CNT_LO(k) and then
CNT_HI(k) with no other CNT_LO read between. A counter includes an event from the second
cycle after the event's cycle, so counts are exact once the block has been idle for two
cycles. Counters 0 to 15 are line A's and 16 to 31 line B's, in this order:

.. list-table:: Line counters, k = 16 x line + i
   :header-rows: 1
   :widths: 6 18 76

   * - i
     - Name
     - Counts
   * - 0
     - FRAMES
     - frames ended after the line was in sync. Once the block is idle and holds no packet,
       FRAMES is the sum of counters 1 to 13.
   * - 1
     - RECORD
     - frames forwarded as data records
   * - 2
     - CONTROL
     - heartbeat and end packets taken
   * - 3
     - DUPLICATE
     - duplicates dropped
   * - 4
     - ERR_TUSER
     - frames marked bad by the MAC
   * - 5
     - ERR_LENGTH
     - frames with inconsistent lengths
   * - 6
     - ERR_IPV4
     - frames with a bad IPv4 header
   * - 7
     - ERR_PROTO
     - frames that are not IPv4 and UDP
   * - 8
     - ERR_FRAG
     - IPv4 fragments
   * - 9
     - ERR_CHANNEL
     - frames of no channel that takes frames
   * - 10
     - ERR_SESSION
     - frames of another session
   * - 11
     - OVF_CELLS
     - frames dropped for want of cells or an arrival slot
   * - 12
     - OVF_HOLD
     - packets dropped for want of a hold descriptor
   * - 13
     - DRAIN
     - packets dropped or freed because their channel was turned off
   * - 14
     - RESYNC
     - discards after reset
   * - 15
     - RETX
     - retransmissions matched to a channel, whatever their outcome after the match (also
       counted in that outcome)

.. list-table:: Global counters, k = 32 + i
   :header-rows: 1
   :widths: 6 18 76

   * - i
     - Name
     - Counts
   * - 0
     - REC_DATA
     - data records sent
   * - 1
     - REC_GAP
     - gap records sent
   * - 2
     - REC_END
     - end records sent
   * - 3
     - MSG_LOST
     - messages reported lost (the sum of the lost counts of gap records)
   * - 4
     - REQUESTS
     - request frames sent
   * - 5
     - RETX_TIMEOUT
     - retransmission timeouts
   * - 6
     - REC_STALL
     - cycles with o_rec_tvalid high and i_rec_tready low
   * - 7
     - SEQ_STALL
     - cycles in which the sequencer had events and none could be taken for lack of room in
       a queue

Performance
===========

The targets below are the specification's.

.. list-table:: Targets
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Figure
   * - line arbitration
     - Both lines at the input contract, frames of 1 to 20 messages of 20 to 60 bytes on 32
       channels, B a copy of A delayed by a fixed 0 to 425 cycles, each line losing 0.1% of
       its packets at random with no packet lost on both lines, records always ready,
       200,000 packets a line: no drop, no gap record, every message delivered exactly once
       and in order.
   * - latency
     - The header beat of an in-order packet leaves at most 8 cycles after its last input
       beat, with the block otherwise idle and records ready.
   * - retransmission
     - 0.05% of packets lost on both lines, 0.1% more lost on one line, half the input
       contract, 32 channels, a server answering after 2,000 cycles: every lost message
       recovered, no gap record. A request leaves within 16 cycles of its gap becoming
       definite.
   * - bounded loss
     - With a silent server and records ready, every gap becomes a gap record within the
       bound under Bounds, and delivery goes on.
   * - errors
     - 1% of frames in each error class at the input contract: none forwarded, each counted
       once, and the line arbitration target holds for the good frames.
   * - back-pressure
     - Records ready in 50% of cycles at random, and stalled for 10,000 cycles: no deadlock,
       every cell free again when idle, every drop counted, no message delivered twice.
   * - clock
     - 425 MHz at the ASAP7 slow corner.
