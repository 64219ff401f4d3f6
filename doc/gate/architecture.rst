================================
Benitoite risk gate architecture
================================

bnt_gate turns every frame and every register command it sees into an event, decides the
events one per cycle in the order of their stamps, and keeps the state that the checks need in
tables that a single decision stage writes. The order stream's beats wait in a data buffer
while their frame is decided, and the output unit forwards or drops them in decision order, so
an output stall never reaches the decision pipeline. The response tap has no ready, and its
events are decided at the same rate as everything else.

The block runs on one clock, i_clk, at 425 MHz on ASAP7 (2.353 ns), with one synchronous
active-low reset, i_rst_n. What is seen at the ports and registers is specified in the
Benitoite risk gate interface document, whose terms (stamp, slot, room, reserved quantity and
notional, command) this document uses. The gate shares only the library modules with the
bridge and the feed handler.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - bnt_gate_in
     - Order framing and the discard after reset, beat checks, SoupBinTCP and message parse
       from the first beat, length and format checks, the symbol hash, beat writes into the
       data buffer, the kill and enable flags of the stamp cycle, and one order event per
       frame into the order queue.
   * - bnt_gate_rsp
     - Response framing and the discard after reset, parse of the five response types, one
       response entry per frame into the response queue, and the loss of a frame that finds
       the queue full.
   * - bnt_gate_risk
     - The event pipeline: the merge, the rate ticks, the symbol keys, the order table, the
       symbol state and limits, the multiplier, the checks, the decision with its forwarding
       and replay, the session registers and the slot bits. Split into bnt_gate_risk_merge,
       bnt_gate_risk_lookup (R1 and R2), bnt_gate_risk_read (R3 to R5 and the multiplier),
       bnt_gate_risk_decide (D) and bnt_gate_risk, which holds the tables and wires the
       stages.
   * - bnt_gate_out
     - The decision queue, the data buffer's read side, the tx stream, the reject stream, and
       the freeing of buffer beats.
   * - bnt_gate_csr
     - The APB slave, the global and session registers, the command registers, the counters
       and the interrupt.

Types, widths and the register map are in bnt_gate_pkg. The top level bnt_gate wires the units
and has its own file lists, bnt_gate.f and bnt_gate_sim.f. FIFOs are bnt_fifo. The symbol keys
and limits sit behind bnt_sram_1rw, which gains a depth of 64 mapped onto fakeram7_64x256, and
the order table and symbol state behind bnt_rf_1r1w. i_kill passes through bnt_sync, a new
library wrapper of two flops that reset to 0.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 20 10 70

   * - Name
     - Value
     - Meaning
   * - NUM_SES
     - 4
     - sessions
   * - NUM_SET, NUM_WAY
     - 32, 8
     - sets and ways of the symbol keys, NUM_SYM = 256 symbols
   * - NUM_SLOT
     - 128
     - order slots per session, NUM_ORD = 512
   * - BUF_BEATS
     - 16
     - beats of the data buffer
   * - DEC_DEPTH
     - 16
     - entries of the decision queue
   * - ORD_DEPTH
     - 16
     - entries of the order queue
   * - RSP_DEPTH
     - 32
     - entries of the response queue, one per frame
   * - TICK_DEPTH
     - 4
     - rate ticks waiting to be applied
   * - STAMP_W
     - 10
     - bits of a stamp, compared modulo 1024

Events
======

Every event carries its stamp, the value of a free-running 10-bit cycle counter in its stamp
cycle. An event waits less than 512 cycles between its stamp and its decision (see Merge), so
stamps compared modulo 1024 keep their order.

.. list-table:: Order event (ord_event_t)
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - kind
     - 3
     - ENTER, REPLACE, CANCEL, CONTROL, or BAD for a frame that fails FORMAT
   * - session
     - 2
     - tid of the first beat
   * - stamp
     - 10
     - cycle of the last beat's handshake
   * - enabled, killed
     - 2
     - SES_CTRL.ENABLE of the session, and the OR of SES_CTRL.KILL, CTRL.KILL and the
       synchronized i_kill, all as the interface defines them for the stamp
   * - rate_on
     - 1
     - RATE_PERIOD was not 0 for the stamp
   * - refnum
     - 32
     - UserRefNum (Enter, Cancel) or new UserRefNum (Replace)
   * - orig_refnum
     - 32
     - original UserRefNum (Replace)
   * - side
     - 2
     - BUY, SELL, SHORT, EXEMPT (Enter)
   * - quantity
     - 32
     - quantity of the message
   * - price, price_ok
     - 33
     - price bits [31:0], and whether the 64-bit price lies in 1 to 2^32 - 1
   * - key, set
     - 69
     - the 8 symbol bytes and their hash (Enter)
   * - pkt_type, msg_type
     - 16
     - frame bytes 2 and 3, for the reject record
   * - beats
     - 2
     - beats that the frame holds in the data buffer, 1 or 2

.. list-table:: Response entry (rsp_event_t)
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - kind
     - 3
     - ACCEPTED, REPLACED, CANCELED, EXECUTED, REJECTED
   * - session, stamp
     - 12
     - tid and the cycle of the frame's last beat
   * - refnum
     - 32
     - UserRefNum, or the new UserRefNum of Order Replaced
   * - orig_refnum
     - 32
     - original UserRefNum of Order Replaced
   * - quantity
     - 32
     - quantity of the message, 0 for a dead Order Accepted or Order Replaced

Order Replaced takes one entry of the response queue and is picked twice, first as the event of
its original and then as the event of its new order. Frames that change no state (malformed,
other types, control packets) are counted in bnt_gate_rsp and make no entry.

A command event holds the operation, the session, the index and the 256 bits of CMD_DATA as
they were when CMD was written, with the write's stamp.

.. list-table:: Decision (decision_t), bnt_gate_risk to bnt_gate_out
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - pass
     - 1
     - forward the frame, or drop it with a record
   * - reason
     - 4
     - reason code of the interface's check table, 0 on a pass
   * - session
     - 2
     -
   * - pkt_type, msg_type
     - 16
     - from the event
   * - refnum
     - 32
     - from the event
   * - beats
     - 2
     - the frame's beats in the data buffer

Signals between units
=====================

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - From, to
     - Signals
     - Carries
   * - bnt_gate_in to bnt_gate_out
     - buf_wr_valid, buf_wr_beat
     - A beat written into the data buffer at the tail (data, keep, last).
   * - bnt_gate_out to bnt_gate_in
     - buf_free
     - Free beats of the buffer, registered.
   * - bnt_gate_in, bnt_gate_risk
     - ord_valid, ord_ready, ord
     - The order queue's head (ord_event_t).
   * - bnt_gate_rsp, bnt_gate_risk
     - rsp_valid, rsp_ready, rsp, rsp_second
     - The response queue's head (rsp_event_t). rsp_second tells the merge that the first
       event of an Order Replaced has been picked.
   * - bnt_gate_csr, bnt_gate_risk
     - cmd_valid, cmd_ready, cmd
     - The command event. cmd_valid stays high until the command is picked.
   * - bnt_gate_risk to bnt_gate_csr
     - cmd_done, cmd_result, cmd_data
     - The command's decision, its result code, VALID and the data that a read returns.
   * - bnt_gate_csr to bnt_gate_risk
     - tick_valid, tick_stamp, ses_rate
     - A rate tick and its stamp, and each session's refill and depth.
   * - bnt_gate_csr to bnt_gate_in
     - ses_ctrl[NUM_SES], ctrl_kill, rate_on
     - Registered settings that bnt_gate_in samples for each order's stamp.
   * - bnt_gate_risk to bnt_gate_out
     - dec_valid, dec
     - One decision per decided order (decision_t). The queue cannot be full (see Output
       unit), so there is no ready.
   * - bnt_gate_in, bnt_gate_rsp, bnt_gate_risk, bnt_gate_out to bnt_gate_csr
     - cnt_ev, cnt_ses, irq_ev
     - Counter pulses with their session, and interrupt causes.

Input units
===========

bnt_gate_in and bnt_gate_rsp start in discard after reset and leave it after the first beat
with tlast. From then on the beat after a tlast starts a frame. Every field that a check or an
event needs lies in the frame's first 64 bytes, so both units parse the first beat into
registers as it is taken, and only the frame length, the tkeep rules and the beat count wait
for tlast. Both count the beats and the tkeep bits of the last beat to form F, and compare it
with the packet length and the message's length at tlast.

bnt_gate_in computes the symbol's set from the first beat with an XOR tree of three levels. It
writes the first two beats of every frame into the data buffer and counts the others without
storing them. In the cycle after tlast it forms the order event with the flags of SES_CTRL,
CTRL.KILL and RATE_PERIOD from bnt_gate_csr and the synchronizer's output, and pushes it into
the order queue. The order queue has ORD_DEPTH entries and the data buffer holds at most 16
undecided frames, so the queue is never full when a frame ends.

bnt_gate_rsp pushes one entry for each frame of the five response types at tlast. A frame that
finds the response queue full is dropped whole, an Order Replaced included, and RSP_LOST is
pulsed. Counters of the frame's type and RSP_FORMAT and RSP_OTHER are pulsed by bnt_gate_rsp.
RSP_UNMATCHED and RSP_EXCESS come from the decision stage.

Merge
=====

Each input hands its events to the merge so that an event with stamp t is at the head of an
otherwise empty queue in cycle t + 3 at the latest. bnt_gate_in forms the order event in cycle
t + 1 and pushes it at the end of that cycle, bnt_gate_rsp does the same with a response, and a
command is held in bnt_gate_csr from cycle t + 1. The merge may pick an event in cycle c only
if its stamp is at most c - 3. Every event with an earlier stamp has then reached its queue, so
the merge picks, among the three heads that are eligible, the one with the smallest stamp, and
on equal stamps a response before a command before an order. The pick is registered, and the
event enters R1 in the next cycle.

SES_CTRL, CTRL.KILL, RATE_PERIOD's on or off and i_kill make no events. bnt_gate_in takes them
in cycle t + 1 of an order stamped t into the order's event, from registers that hold every
APB write completed by cycle t and from the synchronizer's output, which in cycle t + 1 shows
the pin as sampled at the start of cycle t. That gives the outcome of a configuration event
for each write or edge, ordered before the orders of its cycle, and it takes no slot.

The merge picks nothing in a cycle in which the replay buffer has events to send again (see
Replay), and nothing in the 5 cycles after it picks a command that writes the symbol keys or
limits (SYM_ADD, SYM_DEL, LIMIT_WRITE), and again in the 5 cycles after it sends such a command
again after a replay. Those commands write the key and limit macros at their decision, and the
pause lets every later event read the macros after that write. Such a command is always the
last event that a replay drops, because its own pause leaves nothing behind it. Other commands
and every order and response take one slot.

A response or command waits behind events with older stamps only. At most 16 undecided orders
hold the data buffer, a command takes at most 6 slots, and responses bring at most two events
every 4 cycles. With at most one command every 32 cycles, a wait W is then at most
16 + 6W / 32 + W / 2 plus a few cycles for the event that is being picked and the rounding of
the rates, so W stays below 55 cycles and the response queue holds at most 15 frames. Each
replay ahead adds 7 cycles, and 5 more for the one command that it can send again. Each
replay needs a rejected order ahead, of which there are at most 16, so every wait stays below
426 cycles, under the 512 that the stamp width allows.

Rate ticks take no slot. bnt_gate_csr makes a tick every RATE_PERIOD cycles and queues its
stamp (TICK_DEPTH entries, ticks at least 128 cycles apart). The decision stage applies a waiting
tick before it decides the first event whose stamp is at or after the tick's, or by itself in a
cycle c in which D holds no event, the tick's stamp is at most c - 3, and no event in R1 to
R5, in the replay buffer or at the head of a queue has an earlier stamp. An event that waited
behind a backlog can find up to four ticks due, because a tick waits only while an event with
an earlier stamp is undecided, which is less than 426 cycles. R5 forms refill x 1 to x 4, and D
counts the ticks that are still waiting in its own cycle with a stamp at or before the event's,
selects that multiple and saturates at the depth. A tick that D applied by itself in the
previous cycle has left the queue and is not counted again.

Pipeline
========

Every picked event passes the same stages, one cycle each. The cycle is given from the event's
stamp t for an event picked as soon as it is eligible.

.. list-table::
   :header-rows: 1
   :widths: 8 8 84

   * - Stage
     - Cycle
     - Work
   * - M
     - t + 3
     - Pick, as above.
   * - R1
     - t + 4
     - Enter: read the key set at the event's set (two fakeram7_64x256, 512 bits). Replace:
       read the order table at the original's slot. Response: read the order table at the
       response's slot. SYM_ADD and READ_SYM: read the key set of the index. READ_ORDER and
       ORDER_DROP: read the order table at the slot.
   * - R2
     - t + 5
     - Compare the event's key with the 8 ways, masked by the key valid bits. The way that
       matches gives the symbol index set x 8 + way. SYM_ADD's compare finds a DUPLICATE, and
       READ_SYM keeps way INDEX mod 8. Order table data arrives.
   * - R3
     - t + 6
     - Choose the symbol index, side and price (Speculation). Read the limits
       (fakeram7_256x256) and the symbol state (bnt_rf_1r1w) at the symbol index. Multiplier
       stage 1.
   * - R4
     - t + 7
     - Limits and symbol state data arrive. HALTED, SIDE, QTY and PRICE are formed, and the
       order's side chooses the room. Multiplier stage 2.
   * - R5
     - t + 8
     - Multiplier stage 3 gives the notional. NOTIONAL is formed. The forwarding matches
       for D are formed from the slot and symbol index against the events ahead, and the
       rate refill sums against the waiting ticks.
   * - D
     - t + 9
     - Forward, check, decide and write (below). An order pushes its decision.
   * - out
     - t + 10
     - bnt_gate_out takes the decision from the empty queue's bypass and moves beat 0 or the
       record into its output register.

Decision stage
--------------

The decision stage reads the session registers, the slot bits (valid, open, replacing,
replaced-by) and the key valid bits directly from their registers, which only D writes. It
takes the order table entry and the symbol state through forwarding, checks, and then writes in
the same cycle:

* the order table entry of one slot (bnt_rf_1r1w, written at the end of the cycle),
* the symbol state of one index,
* the slot bits of up to two slots (the event's own and, for a passed Replace or a Rejected of
  a replacement, the original's),
* the session registers of the event's session (credit room, credit limit, charged notional,
  last UserRefNum, rate bucket, refill, depth), and every bucket for a tick,
* for SYM_ADD, SYM_DEL and LIMIT_WRITE, the key set or limits word and the key valid bits.

Every write is the whole new value of its field, never a delta, so forwarding is a select.

The checks are formed in parallel and the first that fails, in the interface's order, gives the
reason. The formats, session, kill, rate-on and price range are known from the event. REFNUM
compares with the last UserRefNum, SLOT reads the valid bit of the new slot, and UNKNOWN uses
the key hit or the original's slot bits and full UserRefNum. HALTED, SIDE, QTY, PRICE and
NOTIONAL come registered from R4 and R5. POSITION compares the quantity with the forwarded
room and CREDIT the notional with the credit room.

Every new room, credit room and reserved value is formed beside the compares for each case
that the event can take, and the outcome selects one. For a response the clamp to the reserved
quantity (quantity above the reserved) is a compare of the message quantity with the forwarded
reserved quantity, and it selects between the sums with the message quantity times the price
and the sums with the forwarded reserved values.

Forwarding
----------

A decision at D in cycle c presents its writes of the order table and symbol state in cycle c,
and its register writes take effect at the end of cycle c. A read presented to bnt_rf_1r1w in
cycle c returns in cycle c + 1 the data with every write presented in cycle c or earlier,
because the wrapper forwards a write to the read address of the same cycle. An event whose R1
is in cycle c therefore misses only the decisions of cycles c + 1 to c + 4, and one whose R3 is
in cycle c misses those of c + 1 and c + 2.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - State
     - Read
     - Taken at D from
   * - order table entry
     - R1 (t + 4)
     - the newest decision of the last 4 cycles that wrote the same slot, else the read.
       The read itself sees a write of the same cycle (the wrapper forwards it).
   * - symbol state
     - R3 (t + 6)
     - the newest decision of the last 2 cycles that wrote the same index, else the read
   * - slot bits, key valid bits, session registers
     - D
     - the registers, which hold every earlier decision
   * - symbol keys, limits
     - R1, R3
     - the macros, which no event in flight can have changed, because commands that write
       them pause the merge

Speculation
-----------

A Replace, a response or an ORDER_DROP needs at R3 the symbol index, side and price of the
order it names, before the up to three events ahead of it in R4, R5 and D have been decided.
The three never change while an order is valid. R3 takes them from the newest of these
sources:

#. an event in R4, R5 or D that would create the same slot if it passes (an Enter or a Replace
   with that slot as its new slot, or an ORDER_LOAD) and whose UserRefNum equals the one the
   event names and, for an Enter or Replace, is above the session's last UserRefNum in the
   R3 cycle,
#. the decision of the previous cycle, if it wrote the slot's entry,
#. the entry read at R1.

A creator whose UserRefNum differs is passed over, because the event cannot match an order that
it creates. An Enter or Replace whose UserRefNum is not above the last UserRefNum is passed
over as well, because it will fail REFNUM, so a host that repeats UserRefNums causes no
replay. Only REFNUM_WRITE can lower the last UserRefNum. The guess is therefore
wrong only when an older order with the same UserRefNum is valid and that UserRefNum is above
the last one, which needs an ORDER_LOAD above it or a REFNUM_WRITE that lowered it.

Replay
------

At D an event that matches a valid order whose symbol index, side or price differs from what
R3 used is not decided. In that cycle nothing is written or pushed for it, and it, every event
in R1 to R5 and the event that the merge picks in that same cycle are dropped from the
pipeline. A replay buffer holds every picked event until its decision, seven at most (M to D),
and the merge sends the dropped events again in their order, from the next cycle, before any
new event and ahead of any events that an earlier replay left waiting in the buffer. When the
event comes back to R3, every event with an older stamp has been decided, so its R3 sources
are exact and it is decided. An event dropped behind it can replay again on its own second
pass, but each rejected creator causes at most one replay. A replay costs 7 slots and never
changes an outcome, which stays that of stamp order.

The protocol model of the event pipeline found that a replay which drops only R1 to R5 lets the
event picked in the replay's cycle enter R1 ahead of the older events sent again, and be decided
out of stamp order. In its case, order 1 (buy 1) is open on symbol S with no long room left, a
stale Enter repeats UserRefNum 1 on symbol T at stamp t, an Order Canceled of order 1 follows at
t + 1 and replays at D, and Enter 3 (buy 1 on S, stamp t + 7) is picked in the replay's cycle.
Enter 3 must pass on the room that the Canceled gives back, and without the fix it is decided
first and rejected as POSITION. The same model found the forwarding windows exact. A window of
3 decisions for the order table or of 1 for the symbol state fails, and without speculation
source 1 the outcomes still hold because a replay covers every wrong guess, so that source only
saves the replays of a Replace right behind its original's Enter.

Tables
======

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Table
     - Storage
     - Content
   * - symbol keys
     - two fakeram7_64x256 side by side, words 0 to 31 used, one port
     - one set per word, the 8 bytes of each way. The macros have no write mask, so SYM_ADD
       reads the set at R1 and writes the merged word at D.
   * - key valid
     - 256 registers
     - one bit per symbol index
   * - limits
     - one fakeram7_256x256, one port
     - one word per index, the 226 bits of the interface's limits layout
   * - symbol state
     - bnt_rf_1r1w of 120 bits, two of them (index bit 7), four fakeregfile_128x64
     - long room, short room and position, 40 bits each, two's complement
   * - order table
     - bnt_rf_1r1w of 171 bits, one per session, twelve fakeregfile_128x64
     - UserRefNum bits [31:7] (25), symbol index (8), side (2), price (32), reserved quantity
       (32), reserved notional (64), has-original (1) and original slot (7)
   * - slot bits
     - registers, 10 bits x 512
     - valid, open, replacing, replaced-by slot
   * - sessions
     - registers
     - credit limit (62), credit room (64), charged notional (64), last UserRefNum (32), rate
       bucket, refill and depth (16 each)

The contents of the macros are not reset. Every read of a macro is qualified by a register
that reset clears (key valid, slot valid) or follows a command that wrote it (the limits and
symbol state of an index are written by SYM_ADD before any event can find the index).

Multiplier
==========

The notional is a 32 x 32-bit unsigned product over three stages. R3 forms the four 16 x 16
partial products, which take about 1.5 ns at the slow corner, and registers them. R4 adds the
two middle products and R5 adds the result to the outer two, each a carry-propagate add of at
most 64 bits. Its operands are the message quantity and the message price for an Enter or
Replace, the message quantity and the chosen price for a response, and DATA3 and DATA2 for
ORDER_LOAD. Prices never change once an order is entered, so the product of a message quantity
and the order's price is exact even when the order's other fields change in flight.

Decision loop
=============

A decision on a symbol, slot or session must be seen by the next decision in the next cycle, so
each of the following paths starts and ends at a register within one cycle. The figures are
estimates at the slow corner, from about 1.1 ns for a 32-bit add and one more carry level per
doubling of width.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Path
     - Steps
     - Estimate
   * - room
     - clock to output 0.1, forward select 0.2, 40-bit compare of quantity and room 1.2,
       accept 0.2, room select 0.2, setup 0.1
     - 2.0 ns
   * - credit
     - clock to output 0.1, 64-bit compare of notional and credit room 1.4, accept 0.2,
       select 0.2, setup 0.1
     - 2.0 ns
   * - release
     - clock to output 0.1, forward select of the reserved notional 0.2, 64-bit add to the
       credit room 1.4, clamp and event selects 0.3, setup 0.1
     - 2.1 ns
   * - release of an Order Accepted
     - as the release, with a 3:2 compressor of 0.3 before the add, because the credit room
       gains n - a x p
     - 2.4 ns
   * - rate
     - clock to output 0.1, 16-bit saturating add of the refill 0.9, zero test 0.3, accept
       0.2, select 0.2, setup 0.1
     - 1.8 ns

The period is 2.353 ns. Each new room and credit room is formed for every case beside the
compares, and only selects follow the accept. The release of an Order Accepted, and of the new
order's event of an Order Replaced, is estimated 0.05 ns over the period, so the decision loop
is synthesized alone before its RTL is written. If the path does not close, those two events
take their price at R2 instead of R3, from the sources one stage further ahead, so that a x p
is ready after R4. R5 then forms n - a x p from every forwarding source but the decision of
the previous cycle, and the merge leaves one slot empty before such an event when the event
picked just before it names the same slot, so D adds a single operand to the credit room.

Output unit
===========

The data buffer is 16 beats of registers (data, keep, last) kept as a ring. bnt_gate_in writes
each accepted beat of a frame at the tail, the first two beats of a frame and no more, and
bnt_gate_out reads from the head. o_ord_tready is high in a cycle when the registered free count
is at least 1. Beats that are not stored (beyond a frame's second, and during the discard after
reset) need no room but are taken under the same ready.

bnt_gate_out takes decisions from the decision queue in order. For a pass it presents the
frame's beats on o_tx, one a cycle while i_tx_tready is high, and frees each at its handshake.
For a reject it presents the record on o_rej and, at its handshake, frees the frame's beats.
Each output has one output register, which is loaded whenever it is empty or its content is
taken in the same cycle. In the cycle in which a frame's last beat or a record is taken, the
next decision is taken from the queue and its first beat or record is loaded, so it is
presented in the next cycle.

.. list-table:: Back-to-back one-beat frames, outputs ready
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Output unit
   * - H
     - frame k's beat is taken, decision k + 1 is taken from the queue and its beat loaded
   * - H + 1
     - frame k + 1's beat is taken, decision k + 2 is taken and its beat loaded

A one-beat frame or a record therefore leaves every cycle, and a two-beat frame every two
cycles. A passed frame followed by a rejected one moves from o_tx to o_rej with no gap, and the
record waits for the frame's last beat to be taken, so the two streams keep decision order.

A decision is pushed for every decided order and every decided order holds at least one beat,
so the decision queue holds at most 16 entries and is never full.

Register unit
=============

bnt_gate_csr is the APB slave with no wait states. It holds CTRL, RATE_PERIOD, SES_CTRL and the
interrupt status and enable, and gives bnt_gate_in their registered values. A write of CMD while
BUSY is clear copies CMD and CMD_DATA into the command event, sets BUSY and offers the event to
the merge until it is picked. cmd_done clears BUSY, writes RESULT and VALID and, for a read, the
returned words into CMD_DATA. The rate timer counts RATE_PERIOD cycles, or 128 for smaller
non-zero values, from the last write of RATE_PERIOD and queues a tick stamp each time it
expires. STATUS.IDLE is the AND of the units' empty flags (inputs between frames, data
buffer, queues, command, replay buffer and pipeline stages).

The 122 counters of 64 bits (29 for each session and 6 global) are registers. Their pulses
come with a session and are registered once before they are counted, so a counter shows an
event two cycles after it. The interrupt status bits are set from the same pulses, from
cmd_done and from the rising edge of the synchronized i_kill.

Latency
=======

.. list-table:: Latency of an order, gate otherwise idle and both outputs ready
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - t
     - last beat handshake, beat written to the buffer
   * - t + 1
     - frame checks, symbol hash, flags, order event pushed
   * - t + 2
     - event at the order queue's head
   * - t + 3
     - merge pick
   * - t + 4 to t + 8
     - R1 to R5
   * - t + 9
     - decision, pushed to the decision queue
   * - t + 10
     - bnt_gate_out takes the decision and loads its output register
   * - t + 11
     - o_tx_tvalid with the first beat, or o_rej_tvalid with the record

A passed order's first beat and a rejected order's record are presented 11 cycles after the
last beat's handshake, against the target of 12. A command written in cycle t is decided in
cycle t + 9 and CMD_STATUS.BUSY reads 0 from cycle t + 10.

Throughput
==========

With one-beat orders at one a cycle and no responses, an order holds its beat from cycle t to
its handshake in cycle t + 11, so 12 beats are in use and the buffer never fills. Each response
frame takes one slot and Order Replaced two, so with a response every 4 cycles and a fifth of
them Order Replaced, responses take 0.30 of the slots and orders can have 0.70. The orders then
wait in the order queue, and 16 buffer beats cover the 12 cycles of latency and a queue of 4
orders. Commands take 1 slot, or 6 for those that pause the merge, and replays 7.

Reset
=====

Every control register takes its reset value in a reset cycle. The key valid bits, the slot
bits, the session registers, the queues, the replay buffer, the tick queue and the data buffer's
pointers are cleared, and both inputs start their discard. The synchronizer's flops reset to 0.
The macros keep their contents, which no event reads before a command has written them.

Assertions
==========

Besides the handshake and FIFO assertions of each unit, bnt_gate_risk asserts that the merge
never picks an event whose stamp is above c - 3 or below the previous pick's, that no slot is
created while valid, that a passed order leaves no room or credit room below zero, that every
released quantity is at most the reserved, and that the event that triggers a replay is decided
at its next pass. bnt_gate_out asserts that the decision queue never overflows and that every freed beat was
stored.
