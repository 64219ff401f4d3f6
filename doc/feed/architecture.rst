===================================
Benitoite feed handler architecture
===================================

bnt_feed takes the A and B copies of a market-data feed and gives the host one in-order
stream of records per channel. Each line has its own receive pipeline, which parses a frame's
headers from its first two beats, decides at header time whether the frame is admitted, and
writes the payload into the line's bank of the packet buffer as 64-byte cells, shifted so that
the first message block starts at byte 0 of a cell. At the end of the frame it pushes one
arrival event. The sequencer decides one event a cycle against per-channel state held in
registers. It forwards a packet, holds it in a hold store ahead of a gap, drops it, or
reports a gap, and each action leaves it as a push into the record queue, a free queue of the
buffer or the request unit. The output unit reads forwarded packets back from the buffer and
sends them as records. The payload is never copied, so a packet's cells stay where the
receive pipeline wrote them until the output unit reads them or the packet is dropped.

The block runs on one clock, i_clk, at 425 MHz on ASAP7, with one synchronous active-low
reset, i_rst_n. A logic stage has about 2.2 ns. What is seen at the ports is specified in the
Benitoite feed handler interface document, whose terms (E, L, S, N, G, cell) this document
uses. The block shares only the library modules with the bridge.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - bnt_feed_rx
     - One instance per line (parameter LINE). Framing and resynchronisation, header parse,
       IPv4 header checksum, channel match, session check, early duplicate drop, cell and
       arrival-slot admission, payload realignment, cell writes, the arrival FIFO and the
       line's counter events.
   * - bnt_feed_buf
     - The packet buffer, one bank per line. Free bitmaps and counts per sub-bank, cell
       reservations, prefetched free indices, per-cell links, sub-bank port arbitration with
       the write queues, the packet reader for bnt_feed_out and one walker per bank that frees
       dropped packets.
   * - bnt_feed_seq
     - The sequencer. Channel state, the event pick, the decision pipeline with its bypass,
       the hold store and its lists, re-examination, the skew and retransmission timers, gap
       and end records, retransmission requests, draining, and the channel view that the
       lines read.
   * - bnt_feed_out
     - The record queue, record header beats, payload reads from the buffer, the record
       stream and the record counters.
   * - bnt_feed_req
     - One pending request per channel, a round robin across channels, and the request frame.
   * - bnt_feed_csr
     - The APB slave, global settings, the channel table, channel status, the counters and the
       interrupt.

Types, widths and the register map are in bnt_feed_pkg, which the feed units import instead
of the bridge's bnt_pkg. The top level bnt_feed wires the units. FIFOs are bnt_fifo and round
robins are bnt_rr_arb. The buffer's macros sit behind bnt_sram_1rw and the hold store's behind
bnt_rf_1r1w.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 20 10 70

   * - Name
     - Value
     - Meaning
   * - NUM_CH
     - 32
     - channels
   * - BANK_CELLS
     - 512
     - cells of 64 bytes in one line's bank, in NUM_SUB = 2 sub-banks of SUB_CELLS = 256
   * - MAX_CELLS
     - 23
     - cells of the largest payload, 1452 bytes
   * - ARR_DEPTH
     - 8
     - arrival FIFO entries per line
   * - REC_DEPTH
     - 8
     - record queue entries
   * - FREE_DEPTH
     - 4
     - packets waiting in each bank's free queue
   * - HOLD_DEPTH
     - 128
     - hold descriptors per line

Signals between units
=====================

The table names each group by the signals of its sending unit, without the i\_ and o\_
prefixes. Every group with valid and ready is a handshake, and the others are levels or
single-cycle pulses.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - From, to
     - Signals
     - Carries
   * - bnt_feed_rx to bnt_feed_buf
     - rsv_valid, rsv_sub, rsv_first, rsv_second
     - A reservation at admission. ceil(k/2) cells are reserved in the start sub-bank rsv_sub
       and floor(k/2) in the other.
   * - bnt_feed_buf to bnt_feed_rx
     - avail[NUM_SUB]
     - Cells of each sub-bank that are free and not reserved. Registered, and including every
       reservation, return and free of earlier cycles.
   * - bnt_feed_rx to bnt_feed_buf
     - ret_valid, ret_cells[NUM_SUB]
     - Reserved cells that a frame did not use, returned once at its end.
   * - bnt_feed_rx to bnt_feed_buf
     - wr_valid, wr_sub, wr_first, wr_data
     - A cell write. wr_first marks the first cell of a packet.
   * - bnt_feed_buf to bnt_feed_rx
     - wr_cell
     - The cell {sub-bank, index} given to the write, in the same cycle.
   * - bnt_feed_rx, bnt_feed_seq
     - arr_valid, arr_ready, arr
     - One arrival event per admitted frame (arrival_t, below).
   * - bnt_feed_seq to bnt_feed_rx
     - ch_view[NUM_CH]
     - Per channel, registered: accept (frames are taken), learn_any (any session is taken),
       dup_check (the early duplicate check may run), the session and E.
   * - bnt_feed_seq, bnt_feed_buf
     - free_valid, free_ready, free, per bank
     - A packet to free by its links (free_t: first cell and cell count).
   * - bnt_feed_seq, bnt_feed_out
     - rec_valid, rec_ready, rec
     - A record into the record queue (record_t: the header fields, first cell and cell
       count).
   * - bnt_feed_seq, bnt_feed_req
     - req_valid, req_ready, req
     - A retransmission request (retx_req_t: channel, session, first sequence number and
       count).
   * - bnt_feed_out, bnt_feed_buf
     - pkt_valid, pkt_ready, pkt_line, pkt
     - A forwarded packet to read (free_t and its line).
   * - bnt_feed_buf, bnt_feed_out
     - cell_valid, cell_ready, cell_data, cell_last
     - The packet's cells in order.
   * - bnt_feed_csr to bnt_feed_rx, bnt_feed_seq, bnt_feed_req
     - global, ch_cfg[NUM_CH]
     - Global settings (global_cfg_t) and the channel table (ch_cfg_t).
   * - bnt_feed_seq to bnt_feed_csr
     - ch_status[NUM_CH], hold_free[NUM_LINE], drained
     - Mode, draining, learned, held cells and E of each channel, free descriptors of each
       hold store, and a pulse when a drain has freed its last packet.
   * - bnt_feed_buf to bnt_feed_csr
     - free_cells[NUM_LINE]
     - Free cells of each bank.
   * - bnt_feed_rx, bnt_feed_seq to bnt_feed_csr
     - cnt_ev (LINE_CNT bits per line)
     - Line counter pulses, indexed by line_cnt_e. The receive pipeline and the sequencer may
       pulse the same counter of a line in one cycle, and both are counted.
   * - bnt_feed_seq, bnt_feed_out, bnt_feed_req to bnt_feed_csr
     - gcnt_ev, lost_count, sent
     - Global counter pulses, indexed by global_cnt_e. The units drive disjoint bits, and the
       top level ORs them, with req's sent pulse as REQUESTS. lost_count comes with REC_GAP.

.. list-table:: Arrival event (arrival_t)
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - kind
     - ARR_DATA, ARR_HEARTBEAT, ARR_END, or ARR_DROP for an admitted frame found bad at its
       end, whose cells must be freed
   * - retx
     - the frame matched as a retransmission
   * - ch, session
     - the matched channel and the frame's session
   * - seq, seq_end
     - S and N. N = S + count is added in the receive pipeline, so the sequencer's loop holds
       no adder. For a heartbeat or end packet N = S.
   * - count, pay_bytes
     - message count and payload bytes P
   * - first_cell, cells
     - the packet's first cell and its k cells

Receive pipeline
================

Framing
-------

After reset each line discards beats up to and including the first beat with tlast and pulses
RESYNC once, at that tlast. From then on the beat after a tlast starts a frame, and the first
two beats of each frame go to the parser.

Header parse
------------

The headers of a taken frame end at byte 14 + 4 + 60 + 8 + 20 = 106 at most, so they are always
within beats 0 and 1. Every field is taken from a fixed set of byte positions selected by the
tag and the IHL, and bytes past the end of the frame are taken as zero. The IPv4 header checksum
is summed from each beat's share of the 4 x IHL header bytes and checked once beat 1 has been
seen, or at tlast for a frame of one beat. The number of stages from beat 1 to the admission
decision is left to bnt_feed_rx's design. The checks of the interface's frame outcome table are
made in parallel and reduced in that table's order. Classes that can only be seen at the end of
the frame (tuser, a frame shorter than H + T) are added at tlast.

Channel match and session
-------------------------

The destination address and port are compared with every channel's group address and port, and
for a retransmission the destination with OWN_IP and OWN_PORT and the source with every
channel's server address and port. The 32 compares run in parallel, channels whose view does not
accept frames are masked, and the lowest channel that matches either way wins. The frame is
marked as a retransmission, and RETX is pulsed, only when that channel matched by its server
address and port alone. The frame's session is then compared with the view's session unless
learn_any is set.

Early duplicate drop
--------------------

A data packet with N <= E of its channel's view is dropped before admission and counted as
DUPLICATE. The view is registered in the sequencer, so E is a few cycles old. While a channel
runs, E only grows, so the stale E can let a duplicate through but never drops a needed
packet. Arming a channel can lower E. The sequencer therefore clears dup_check when it arms a
channel and sets it again only once the new E is in the view that both lines read.

Admission
---------

Admission is decided once per frame at header time. The payload's cell count is k = ceil(P / 64)
with P = T - 4 x IHL - 28, found by an add and a shift. The start sub-bank is the one with more
available cells, and sub-bank 0 on a tie. The frame is admitted only if ceil(k/2) cells can be
reserved in the start sub-bank, floor(k/2) in the other, and one slot in the line's arrival
FIFO, counting the entries and the slots already reserved. Heartbeat and end packets take a slot
and reserve and write no cells. A frame that is not admitted is discarded to its tlast and
counted as OVF_CELLS, unless a row above it in the outcome table applies at its end. bnt_feed_rx
reserves only when both sub-banks have room, and bnt_feed_buf asserts that it does.

The slot is reserved at admission because a frame whose cells are written must always be
able to push its arrival. A full record queue holds an arrival that may push a record at the
head of the arrival FIFO, the FIFO then fills behind it, and further frames are refused at
admission, where their loss is counted and handled like any other loss. Arrivals that push
no record are not held by the record queue (see Events).

Realignment and cell writes
---------------------------

The first message block starts at byte M + 20 of the frame, between bytes 62 and 106. The
pipeline holds the previous beat in a register and forms each cell from the end of one beat
and the start of the next, so that payload byte 64j + i is byte i of cell j. Bytes past P in
the last cell are left as they come, and padding past H + T is not written. The cells of a
packet alternate sub-banks, starting on the reserved start sub-bank. bnt_feed_buf gives every
write its cell in the same cycle and links the packet's previous cell to it, unless the write
has wr_first. Every write has a reserved cell, so a write is never refused, and at most one
write is presented a cycle.

At tlast the unused reservations are returned, which happens only for a frame cut short, and
the arrival is pushed once the frame's last cell write has been presented. An admitted frame
found bad at its end (tuser, shorter than H + T) is pushed as ARR_DROP, so that the sequencer
frees its cells, and the pipeline counts its class. The pipeline pulses FRAMES at every frame
end after resync and exactly one outcome class for every frame that it does not admit or
pushes as ARR_DROP.

Packet buffer
=============

Banks and macros
----------------

Each line writes only its own bank, so the lines never contend for a write port. A bank holds
512 cells (32 KiB) in two sub-banks of 256 cells. A sub-bank is two fakeram7_256x256 macros
side by side (256 words of 256 bits, one port, no write mask) behind bnt_sram_1rw, so a cell
is one word of the pair and the buffer has eight macros. Reads are synchronous, with the data
in the next cycle.

Free cells
----------

Each sub-bank keeps a bitmap of 256 free bits, a free count and a reserved count, and offers
avail, the free cells that are not reserved, from registers. A reservation, a return, a cell
allocated by a write and the cells freed by the reader and the walker all change these counts
in the cycle they happen, and are seen in avail from the next cycle. The next free index of
each sub-bank is picked ahead from registered state, so a write gets its cell in the cycle it
is presented, with no search of the bitmap in that cycle.

Links
-----

Because a packet's cells alternate, the link of a cell always points into the other
sub-bank, and it needs only the 8-bit index there. The links are kept in registers beside the
bitmaps, 2,048 bits per sub-bank. A cell's link is written when the next cell of its packet is
written on the line. A packet is named by its first cell and its cell count, and its cells are
found by following the links from the first.

Sub-bank ports
--------------

Each sub-bank serves one access a cycle. A line writing one cell a cycle uses each sub-bank
every other cycle, and a packet read at one cell a cycle does the same. Cell writes pass
through a three-entry write queue per sub-bank and reach the macro one cycle or more after
they are presented. The packet read goes first when the queue holds one write, or two writes
and no new write arrives in the cycle, provided that no queued write is to the cell being
read. Otherwise the oldest queued write goes first. A queue therefore holds at most two
writes at the start of a cycle, and a read never sees a cell before its write, which is
checked by comparing the read's cell with the queue's head and tail.

When a frame starts on the sub-bank where the frame before it ended, the line writes that
sub-bank in two cycles in a row, and the phase of its writes moves by one cycle. The queue
takes the extra write and drains it a cycle later, so the reader keeps one cell a cycle through
the change. While both lines write a cell every cycle, the two sub-banks of the line's bank are
fully used, and a run of changes that all land on one sub-bank, or a read that meets a full
queue at the reader's own change of sub-bank between two packets, makes the read wait a cycle.
The buffer unit testbench measures one cell a cycle, less the first read, with a change of
phase at every frame, and 0.980 to 0.986 cells a cycle with random start sub-banks
(unit/feed_buf, run by make test).

Reader and walker
-----------------

The reader takes a packet from bnt_feed_out (line, first cell, cell count), follows its links
and streams its cells in order at one cell a cycle while cell_ready is high, with cell_last on
the last, except for the waits for queued writes described under Sub-bank ports. It frees each
cell as it reads it. The buffering between the macros' read and cell_ready is left to
bnt_feed_buf's design.

Each bank has a walker, which takes packets from its free queue (FREE_DEPTH entries) and
frees one cell a cycle by following the links. It uses no data port, so dropping packets
takes nothing from the lines or the reader. Freed cells return to the bitmaps and counts, and
free_cells shows the free cells of each bank.

Sequencer
=========

Channel state
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - mode
     - OFF, ARMED, RUN, WAIT, RECOVER or ENDED
   * - session, learned
     - the channel's session, and whether it was learned
   * - E
     - the expected sequence number
   * - L_A, L_B
     - each line's furthest end
   * - end_seen, end
     - an end packet was taken, and its S
   * - timer
     - the skew window in WAIT, the retransmission timeout in RECOVER
   * - retries
     - requests repeated for the gap at E
   * - held
     - cells held by the channel on both lines
   * - pending
     - a re-examination is due
   * - draining
     - the channel was turned off and its lists are not yet empty

The state of all 32 channels is held in registers. The view that the lines read and the
status that the registers show are registered copies of it.

Events
------

An event comes from one of four sources: an arrival from line A, an arrival from line B, a
re-examination, and a timer expiry. A re-examination is due for a channel whose E moved while it
held packets, and an expiry for a channel whose timer ran out. Each of these two sources keeps a
flag per channel (pending and expired) and offers one channel at a time, picked from the
registered flags, which are a cycle old. A round robin among the sources that can be taken
picks one event a cycle. A source can be taken only while the queues can take every push
that its event may make, counting the pushes that the decisions in flight may make, so the
pushes of a decision always fit. A timer expiry may push a record or a request, and a
re-examination a record, a request or a free on either line. An arrival may push a record, a
request and a free on its own line, unless it is classed as pushing no record.

An arrival is classed in every cycle from the channel's registered state, and the class is
used in the next cycle if the arrival waited from the one cycle to the next, because its
offer is then known to be the same. It pushes no record or request, and waits only for room in its line's free
queue, when it is one of these:

* an ARR_DROP, or any packet of an ENDED channel;
* a data packet with N <= E of a channel in RUN, WAIT or RECOVER (a duplicate, or an
  ERR_SESSION);
* a data packet with S > E of a channel in RUN, WAIT or RECOVER with a re-examination
  pending, which is held, or freed as OVF_HOLD or as a duplicate retransmission, and takes no
  gap decision while the re-examination is pending.

The state can be two decisions old when the class is used. The first two classes hold whatever
those decisions were, because E only grows while a channel runs, and a channel is armed again,
which can lower E, only after it has been OFF for longer than two cycles. The third holds only
while neither of those decisions is on the same channel and may push a record, since such a
decision can move E past S or end the re-examination, so the class is dropped in that case. A
session that differs pushes nothing, so the session is not compared. SEQ_STALL counts the
cycles in which some source has an event and none can be taken. A long catch-up of one channel
therefore holds only the line whose next arrival is forwarded, while duplicates and packets
held behind the catch-up keep flowing, and an arrival FIFO fills only behind an arrival that
may push a record.

Pipeline
--------

An event passes these steps in order:

#. Pick, as above.
#. Hold-store read. The heads of the channel's two lists are read from the hold stores. The
   register-file read takes a cycle.
#. Channel-state read. The channel's state is read from the registers, with the bypass below.
#. Decide and write. The event is decided by the rules of the interface's sections Decisions
   and Gap rules, the channel state and lists are written, and the pushes and counter pulses
   are made.

How these steps are spread over stages is left to bnt_feed_seq's design. The decide and write
step takes one cycle, so the loop from a channel's state back to the next decision on it
closes in one cycle, and one channel can take an event in every cycle.

An event of the same channel in the next cycle has read the hold store and the registers before
the previous event's write is visible in them. The bypass replaces what it read with what the
previous event wrote: the whole channel state and the head and tail pointers of both lists,
including a head that was just popped, whose successor becomes the head, and a packet just
pushed onto an empty list. Because the hold store's read takes a cycle, the descriptor of the
head that follows a popped one must reach the next event as well. The way it does is left to
bnt_feed_seq's design.

The loop through E holds comparisons and selects, not adders. S and N come with the arrival,
and the held heads carry their own. S <= E, E < N, N <= E, L > E for each line and the head
compares are formed in parallel, and the new E is selected from N, G or E. G is the smaller of
the candidates that each line past E can offer, which needs one more 64-bit compare in parallel
with the others.

Decisions and pushes
--------------------

A decision can make up to three pushes: a record (data, gap or end) into the record queue, a
packet to free into its bank's free queue, and a request into bnt_feed_req. It also pulses the
line counters RECORD, CONTROL, DUPLICATE, ERR_SESSION, OVF_HOLD and DRAIN, and the global
counters RETX_TIMEOUT and SEQ_STALL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Pushes
   * - data packet forwarded
     - a data record with skip = E - S, and the packet's first cell and cell count
   * - duplicate, dropped retransmission, ARR_DROP, drained packet, OVF_HOLD
     - the packet to its bank's free queue
   * - data packet held
     - none. Its descriptor is written to the hold store and linked at the tail of the
       (channel, line) list.
   * - heartbeat or end packet
     - none. L is raised and an end packet stores the session's end.
   * - definite gap with retransmission on
     - a request for min(G - E, RETX_MAX_COUNT) messages from E
   * - gap reported
     - a gap record for [E, G)
   * - decision that moves E to a stored end, or an end packet with S = E
     - an end record, which follows the data or gap record that moved E, if any

Re-examination
--------------

When a decision moves E while the channel holds packets, its pending flag is set. A
re-examination takes line A's head if it starts at or below E, and otherwise line B's. It frees
the head (DUPLICATE) or forwards it, and the flag stays set. The re-examination that finds no
head starting at or below E clears the flag and applies the gap rules in the same event. A
re-examination picked after the previous event cleared the flag does nothing. No gap decision
(definite gap, hold limit, expiry) is taken while the flag is set, so a gap is never decided on
a head that a re-examination would have dropped or forwarded. Every gap decision has G > E, and
an assertion checks it.

Timers
------

Each channel has one timer. It counts the skew window in WAIT and the retransmission timeout in
RECOVER. When it runs out, the channel's expiry flag is set. The decide step reads the flag
afresh, and an expiry that finds the pending flag set does nothing and leaves its flag set, so
the gap decision is taken once the re-examination has ended. A decision that moves E restarts
the timer and the retry count and clears the expiry flag. The flag is also cleared when the
channel goes to RUN, when a first request starts the timeout, and when the expiry is taken. An
expiry that finds its flag cleared does nothing.

Channel view and arming
-----------------------

Setting ENABLE arms a channel that is OFF with both lists empty. With LEARN the channel goes to
ARMED and its first taken packet sets the session and E. Without it, the channel goes to RUN
with the programmed session and E = CH_START. L_A and L_B are set to the new E. Clearing ENABLE
puts the channel in OFF, clears pending, retries and end_seen, and starts its drain, which frees
every held packet through the free queues, counts each as DRAIN, and pulses drained after the
last. ENABLE set during a drain takes effect once the drain has ended. The view gives each line
accept, learn_any, dup_check, the session and E of every channel from registers.

Hold store
==========

Each line has a hold store of 128 descriptors in a bnt_rf_1r1w, built of fakeregfile_128x64
macros side by side (one read and one write port). A descriptor holds what the packet's record
needs: S, N, message count, payload bytes, first cell and cell count. Each (channel, line)
pair has a list of held packets in arrival order, with head and tail pointers in registers and
a next pointer per descriptor in registers. Free descriptors are kept in registers with their
count, which hold_free shows.

A push writes the descriptor into a free entry and links it at the tail. A pop reads the head
and moves the head pointer to its next. Because a line delivers one channel's packets in
order, a list is sorted by S, and its head is the only entry that a decision needs. A packet
that would be held while its line's store is full is freed and counted as OVF_HOLD, and its
loss is handled as a gap.

Output unit
===========

bnt_feed_out keeps the record queue (REC_DEPTH records) and sends its head. It forms the header
beat from the record's fields at the offsets of the interface's record header. For a data record
with payload, it presents the packet to the buffer's reader and passes the cells on as the
record's beats, with o_rec_tkeep covering P mod 64 bytes on the last and o_rec_tlast there. Gap
and end records, and a data record with no payload, are the header beat alone. Every header
field that the record's type does not carry is 0. It pulses REC_DATA, REC_GAP or REC_END at the
header beat's handshake, MSG_LOST with the gap's lost count with REC_GAP, and REC_STALL in every
cycle with o_rec_tvalid high and i_rec_tready low.

An in-order packet's header beat must leave within 8 cycles of its last input beat when the
block is otherwise idle. The receive unit pushes the arrival in the cycle of the frame's last
cell write, 3 cycles after the last beat (4 for a one-beat frame and for a frame whose last beat
starts a cell), and offers it in the same cycle, because an empty arrival FIFO is bypassed. The
sequencer takes it, decides in the next cycle and offers the record 3 cycles after taking it.
An empty record queue is bypassed as well, so the header beat is presented in the cycle after
the record push. The sequencer cannot take
an arrival before the frame's last cell write, and the reader's first read of the packet comes
at least 3 cycles later, after the write queue has written the cell.

Request unit
============

bnt_feed_req keeps one pending request per channel behind the frame on o_tx, and a newer request
of a channel replaces the pending one. A round robin over the channels with a pending request
picks the next one. The request frame is one beat, built from the global settings, the channel's
server address and port and the request. Its IPv4 header checksum is formed from the fixed
header words, OWN_IP and CH_SERVER_IP. o_tx holds the beat while i_tx_tready is low, and the
sent pulse at the handshake counts REQUESTS.

Registers
=========

bnt_feed_csr is the APB slave with no wait states. It holds the global settings, the channel
table and the interrupt status and enable, and it shows the channel status, the free cells and
the free descriptors. Its 40 counters of 64 bits count the pulses of the units, 16 per line
and 8 global. The pulses are registered before they are counted, so a counter shows an event
two cycles after it. A line counter can take two pulses in one cycle, one from the receive
pipeline and one from the sequencer, and MSG_LOST adds the lost count. The interrupt status
bits are set from the same pulses and from drained. The register map is in the interface
document.

Reset
=====

Every control register takes its reset value in a reset cycle. Every channel is OFF, every
cell and descriptor is free, every list is empty and every FIFO and queue is empty. The
contents of the buffer and hold store macros are not reset, because no cell or descriptor is
read before it is written.

Assertions
==========

Besides the handshake and FIFO assertions of each unit, bnt_feed_buf asserts that every
reservation fits in both sub-banks, that a write queue holds at most two writes at the start
of a cycle and that a read never passes a queued write to its cell. bnt_feed_seq asserts that
every gap decision has G > E, that every record, request and free push of a decision was
counted in the room of its pick, that an arrival classed as pushing no record leaves E, the
mode, the pending flag and the timer alone, and that while an arrival so classed is offered
with room in its free queue, some event is picked in that cycle.
