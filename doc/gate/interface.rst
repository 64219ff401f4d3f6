=============================
Benitoite risk gate interface
=============================

bnt_gate is a pre-trade risk gate on a NIC's order-entry path. It sits between the host's order
stream and the TCP transmit engine that carries the orders to the exchange. Every new order and
every replacement is checked against limits of its symbol and of its session, and is forwarded
unchanged or dropped with a reject record for the host. A tap of the exchange's responses keeps
the open exposure, the positions and the credit current. The gate never forwards an order that
could take a symbol or a session past a limit even if every open order were then filled. It
does not depend on the bridge (bnt_iocb) or the feed handler (bnt_feed). It has one clock,
i_clk, at 425 MHz, and one synchronous active-low reset, i_rst_n. The microarchitecture is
described in the Benitoite risk gate architecture document.

Terms
=====

A session is one TCP session to the exchange and the account that credit is charged to. There
are NUM_SES = 4 sessions, numbered 0 to 3 and carried in tid on every stream. A symbol is 8
ASCII bytes padded with spaces. The gate knows NUM_SYM = 256 symbols by their index, 0 to 255.

A cycle is the clock period that starts at a rising edge of i_clk. A transfer takes place in the
cycle at whose end valid and ready are both high. Cycle t + n is n cycles after cycle t. A reset
cycle starts at a rising edge at which i_rst_n is low, and the first cycle after reset starts at
the first rising edge at which i_rst_n is high again.

An order's slot is its session and the low 7 bits of its UserRefNum, so each session has
NUM_SLOT = 128 slots and the gate NUM_ORD = 512. A slot is valid while it holds an order that
the gate has reserved. The order in a valid slot is pending until the exchange accepts it and
open after that.

For each valid order the gate keeps its reserved quantity q and its reserved notional n,
which is always q times the order's price. For each symbol it keeps the position P, the long
room and the short room, and for each session the credit room. A room is the quantity, or for
credit the notional, that further orders may still reserve. Rooms are signed, because a lowered
limit can leave them negative.

Every event that the gate decides has a stamp, the cycle that fixes its place in the order of
decisions (see Stamps and order).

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
   * - i_ord_tvalid
     - in
     - 1
     - order beat valid
   * - o_ord_tready
     - out
     - 1
     - order beat taken
   * - i_ord_tdata
     - in
     - 512
     - order data, byte i of the beat in bits [8i+7:8i]
   * - i_ord_tkeep
     - in
     - 64
     - order byte enables
   * - i_ord_tlast
     - in
     - 1
     - last beat of a frame
   * - i_ord_tid
     - in
     - 2
     - session of the frame
   * - o_tx_tvalid, o_tx_tdata[511:0], o_tx_tkeep[63:0], o_tx_tlast, o_tx_tid[1:0]
     - out
     -
     - forwarded frames, data, keep and last as they were taken, tid of the first beat
   * - i_tx_tready
     - in
     - 1
     - forwarded beat taken
   * - i_rsp_tvalid, i_rsp_tdata[511:0], i_rsp_tkeep[63:0], i_rsp_tlast, i_rsp_tid[1:0]
     - in
     -
     - response tap, as the order stream but with no ready. Every beat is taken.
   * - o_rej_tvalid
     - out
     - 1
     - reject record valid
   * - i_rej_tready
     - in
     - 1
     - reject record taken
   * - o_rej_tdata
     - out
     - 64
     - reject record
   * - i_kill
     - in
     - 1
     - kill, asynchronous level, active high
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

The order, tx, response and reject streams follow AXI4-Stream. On the outputs valid and the
payload are held until the transfer.

Input contracts
---------------

Order stream. A frame is one or two beats, and every beat but the last has all 64 tkeep bits
set. The last has tkeep contiguous from bit 0 and not zero. A frame that breaks these rules is
rejected as FORMAT, and beats past a frame's second are taken and dropped. The frame's session
is the tid of its first beat. The tid of later beats is ignored, and a forwarded frame carries
the first beat's tid on every beat. The stream can be held off only by
o_ord_tready.

Response tap. Frames follow the same tkeep rules and can have any number of beats, with idle
cycles between beats. The first beats of two frames are at least 4 cycles apart. The
responses of a session come in the order in which the exchange sent them, as its TCP stream
delivers them. The gate keeps up with any traffic that meets this contract while commands come
at most one every 32 cycles and no loaded order's UserRefNum is above its session's last
UserRefNum, as the restore sequence requires. Beyond that a frame that finds the response queue
full is lost and counted (see Errors and outcomes).

i_kill. The pin may change at any time and is taken through a synchronizer. A level that is
held for less than 2 cycles may be missed.

Frames and messages
===================

Framing
-------

Every frame carries exactly one SoupBinTCP packet, starting at byte 0. Every multi-byte field
is big endian. The frame length F is 64 times the number of beats before the last plus the
number of tkeep bits set in the last beat. Bytes at F and above read as zero for every check.

.. list-table:: SoupBinTCP header
   :header-rows: 1
   :widths: 14 22 64

   * - Bytes
     - Field
     - Rule
   * - 0 to 1
     - packet length
     - F - 2
   * - 2
     - packet type
     - 'U' unsequenced data from the host, 'S' sequenced data from the exchange, or a
       control packet
   * - 3 onwards
     - payload
     - an order-entry message in 'U' and 'S' packets, message type at byte 3

The messages are the project's order-entry messages. Their layout follows OUCH 5.0, and
quantities, UserRefNums and prices are unsigned except the price, which is signed with four
implied decimals. A UserRefNum is assigned by the host and must rise within a session. Text
fields are ASCII.

Order messages
--------------

.. list-table:: Enter Order, message type 'O', F = 51 + A
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Use
   * - 3
     - message type
     - 'O'
   * - 4 to 7
     - UserRefNum
     - slot, REFNUM check
   * - 8
     - side
     - 'B' buy, 'S' sell, 'T' sell short, 'E' sell short exempt
   * - 9 to 12
     - quantity
     - checks, reservation
   * - 13 to 20
     - symbol
     - symbol lookup
   * - 21 to 28
     - price
     - checks, reservation
   * - 29 to 30
     - time in force
     - not checked
   * - 31
     - display
     - not checked
   * - 32
     - capacity
     - not checked
   * - 33
     - intermarket sweep eligibility
     - not checked
   * - 34
     - cross type
     - not checked
   * - 35 to 48
     - ClOrdID
     - not checked
   * - 49 to 50
     - appendage length A
     - length check
   * - 51 onwards
     - optional appendage
     - not checked

.. list-table:: Replace Order, message type 'U', F = 44 + A
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Use
   * - 3
     - message type
     - 'U'
   * - 4 to 7
     - original UserRefNum
     - the order replaced
   * - 8 to 11
     - new UserRefNum
     - slot of the new order, REFNUM check
   * - 12 to 15
     - quantity
     - checks, reservation
   * - 16 to 23
     - price
     - checks, reservation
   * - 24 to 25
     - time in force
     - not checked
   * - 26
     - display
     - not checked
   * - 27
     - intermarket sweep eligibility
     - not checked
   * - 28 to 41
     - ClOrdID
     - not checked
   * - 42 to 43
     - appendage length A
     - length check
   * - 44 onwards
     - optional appendage
     - not checked

.. list-table:: Cancel Order, message type 'X', F = 14 + A
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Use
   * - 3
     - message type
     - 'X'
   * - 4 to 7
     - UserRefNum
     - not checked
   * - 8 to 11
     - quantity
     - quantity left after the cancel, 0 cancels all. Not checked.
   * - 12 to 13
     - appendage length A
     - length check
   * - 14 onwards
     - optional appendage
     - not checked

A Cancel changes no state in the gate. The reservation is released by the exchange's Order
Canceled. The gate supports no market orders, because a market order's price is not in the
range that the PRICE check allows.

Control packets from the host are forwarded unchecked when well formed. They change no state
and pass whether their session is enabled or killed, so a session can log in before it is
enabled.

.. list-table:: Control packets from the host
   :header-rows: 1
   :widths: 22 10 68

   * - Packet
     - F
     - Bytes after the header
   * - Login Request 'L'
     - 49
     - 3 to 8 username, 9 to 18 password, 19 to 28 requested session, 29 to 48 requested
       sequence number. Not checked.
   * - Logout Request 'O'
     - 3
     - none
   * - Client Heartbeat 'R'
     - 3
     - none
   * - Debug '+'
     - 3 or more
     - text, not checked

Responses
---------

A response is a message in a sequenced data packet ('S'). F must be at least 3 plus the fixed
length of the message, and the appendage length is not checked. Only the fields named in the
tables are used.

.. list-table:: Order Accepted, message type 'A', F of 69 or more
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Use
   * - 4 to 11
     - timestamp
     -
   * - 12 to 15
     - UserRefNum
     - slot
   * - 16
     - side
     -
   * - 17 to 20
     - quantity
     - accepted quantity
   * - 21 to 28
     - symbol
     -
   * - 29 to 36
     - price
     -
   * - 37 to 38
     - time in force
     -
   * - 39
     - display
     -
   * - 40 to 47
     - order reference number
     -
   * - 48 to 50
     - capacity, intermarket sweep, cross type
     -
   * - 51
     - order state
     - 'D' (dead) is taken as an accepted quantity of 0
   * - 52 to 65
     - ClOrdID
     -
   * - 66 to 67
     - appendage length
     -

.. list-table:: Order Replaced, message type 'U', F of 73 or more
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Use
   * - 4 to 11
     - timestamp
     -
   * - 12 to 15
     - original UserRefNum
     - slot of the original
   * - 16 to 19
     - new UserRefNum
     - slot of the new order
   * - 20
     - side
     -
   * - 21 to 24
     - quantity
     - quantity of the new order
   * - 25 to 32
     - symbol
     -
   * - 33 to 40
     - price
     -
   * - 41 to 54
     - time in force, display, order reference number, capacity, intermarket sweep, cross
       type
     -
   * - 55
     - order state
     - 'D' is taken as a quantity of 0
   * - 56 to 69
     - ClOrdID
     -
   * - 70 to 71
     - appendage length
     -

.. list-table:: Order Canceled 'C' (F >= 21), Order Executed 'E' (F >= 39), Order Rejected 'J'
                (F >= 32)
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Use
   * - 4 to 11
     - timestamp
     -
   * - 12 to 15
     - UserRefNum
     - slot
   * - 16 to 19
     - Canceled: decrement quantity. Executed: executed quantity.
     - quantity released or executed
   * - 20
     - Canceled: reason
     -
   * - 20 to 27, 28, 29 to 36, 37 to 38
     - Executed: execution price, liquidity flag, match number, appendage length
     - not used. Executions are charged at the order's price.
   * - 16 to 17, 18 to 31
     - Rejected: reason, ClOrdID
     -

Any other message type in an 'S' packet, and any other well-formed SoupBinTCP packet from the
exchange, is counted and changes no state.

Stamps and order
================

The gate decides events one at a time, in the order of their stamps. On equal stamps a response
goes first, then a rate tick, then a command, then an order. Order Replaced makes two events
with the frame's stamp, the original's first. Each input port gives one event per cycle at
most, so no other ties arise. The outcome of every event is therefore a function of what was
seen at the ports, and the reference model reproduces each decision by replaying the events in
this order.

.. list-table:: Stamps
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Stamp
   * - order frame
     - the cycle of its last beat's transfer
   * - response frame
     - the cycle in which its last beat is presented
   * - command
     - the cycle in which the APB write to CMD completes
   * - rate tick
     - cycle w + n x RATE_PERIOD for n = 1, 2 and on, where w is the completion cycle of the
       last write of RATE_PERIOD

Settings that an order reads without a command are taken for its stamp. An order sees every
write of SES_CTRL, CTRL.KILL and RATE_PERIOD that completed in its stamp cycle or earlier. It
sees i_kill as the pin was sampled at the rising edge that starts its stamp cycle. Because of
the synchronizer, a change that meets that edge only marginally can be taken one edge later in
silicon. The testbench samples the pin exactly.

Every event can be picked a fixed number of cycles after its stamp, the same for every port,
and is picked only when nothing with an earlier stamp can still come.

.. list-table:: Fixed delays to the merge
   :header-rows: 1
   :widths: 28 72

   * - Port
     - Delay
   * - orders
     - the event can be picked from cycle t + 3, where t is the last beat's transfer
   * - responses
     - from t + 3, where t is the cycle of the last beat
   * - APB command
     - from t + 3, where t is the cycle in which the CMD write completes
   * - i_kill
     - a level sampled at the edge that starts cycle t rides in the events of orders stamped t
       and later, which can be picked from t + 3. The first order stamped t or later is
       therefore the first that the pin can stop.

Checks
======

An Enter Order or a Replace Order passes when every check below passes. Otherwise it is
rejected with the reason code of the first check that fails, in the order of the table.
Limits compare with at most, so an order exactly at a limit passes. All quantities and prices
in the checks are those of the message. For a Replace, the symbol and side are those of the
original order.

.. list-table:: Checks
   :header-rows: 1
   :widths: 6 14 80

   * - Code
     - Name
     - Fails when
   * - 1
     - FORMAT
     - the frame breaks a tkeep rule, has more than two beats, or has F < 3. The packet
       length is not F - 2. The packet type is not 'U' or a control packet of the host, or a
       control packet has the wrong F. The message type is not 'O', 'U' or 'X', F does not
       equal the message's length with its appendage, or the side of an Enter is not one of
       'B', 'S', 'T', 'E'.
   * - 2
     - SESSION
     - SES_CTRL.ENABLE of the frame's session is 0
   * - 3
     - KILL
     - CTRL.KILL, SES_CTRL.KILL of the session, or i_kill is set
   * - 4
     - REFNUM
     - the UserRefNum (Enter) or new UserRefNum (Replace) is not above the session's last
       UserRefNum
   * - 5
     - SLOT
     - the new order's slot is valid
   * - 6
     - UNKNOWN
     - Enter: no valid symbol has the message's 8 bytes. Replace: the original's slot is not
       valid, holds another UserRefNum, is marked as being replaced, or its symbol is no
       longer valid. An original may be pending or open.
   * - 7
     - HALTED
     - the symbol's HALTED flag is set
   * - 8
     - SIDE
     - the side is 'T' or 'E' and the symbol's SHORT_OK flag is clear
   * - 9
     - QTY
     - the quantity is 0 or above MAX_QTY
   * - 10
     - PRICE
     - the price is 0 or below, 2^32 or above, below PRICE_LO or above PRICE_HI
   * - 11
     - NOTIONAL
     - quantity x price is above MAX_NOTIONAL
   * - 12
     - POSITION
     - the quantity is above the long room (side 'B') or above the short room (side 'S',
       'T' or 'E')
   * - 13
     - CREDIT
     - quantity x price is above the session's credit room
   * - 14
     - RATE
     - RATE_PERIOD is not 0 and the session's rate bucket is 0

A Cancel Order is forwarded unless it fails FORMAT or SESSION. A killed session's Cancels
pass. A control packet is forwarded unless it fails FORMAT. Frames with an unsupported message
type, including every other OUCH request, fail FORMAT.

Exposure
========

Orders and limits
-----------------

Each symbol has the limits of the table below. A symbol's long room is MAX_LONG - P less the
reserved quantity of its valid buy orders, and its short room is MAX_SHORT + P less the reserved
quantity of its valid orders of sides 'S', 'T' and 'E'. A session's credit room is its credit
limit less the reserved notional of its valid orders and less its charged notional, which is the
notional of its executions at their orders' prices plus its credit adjustments. The gate keeps
the rooms and the charged notional themselves, updates them at every event as in the next
table, and keeps these equations exactly.

Rooms and positions are 40-bit and the credit room 64-bit two's complement values. A command
that would leave a room or a position outside -2^38 to 2^38 - 1, or the credit room outside
-2^62 to 2^62 - 1, fails as RANGE (see Commands), the credit limit is below 2^62 and every
notional below 2^63. Orders then never take a room below 0, and responses only give back what
was reserved, so no event can take a value out of its width and the arithmetic never wraps.

An Enter or Replace that passes reserves its whole quantity. A Replace reserves in full while
its original stays reserved, because until the exchange answers either order may still be
filled. The reserved exposure is therefore never below what the exchange could still fill, at
any interleaving of fills, cancels and replacements. The protocol model of the order lifecycle
finds a long exposure above the limit when the original is released at the Replace instead.

A response names an order by its session (tid) and UserRefNum, and matches when that slot is
valid and holds the same full UserRefNum. Responses are applied whatever the session's enable
and kill settings, and in the order's pending and open states alike. Matching asks for no state,
so that a response lost beyond the input contract (an Order Accepted, say) does not make the
order's later responses unmatched and leave its reservation in place for good. The quantity of a response
is applied up to the order's reserved quantity q. A response with a larger quantity is applied
as q and counted as EXCESS.

.. list-table:: Effect of each event
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Effect
   * - Enter passes (q, p)
     - The slot becomes valid and pending, with the symbol, side, price p, q and n = q x p.
       The side's room falls by q and the credit room by n. The last UserRefNum becomes the
       order's, and the rate bucket falls by 1 when RATE_PERIOD is not 0.
   * - Replace passes (q, p)
     - The new slot becomes valid and pending, with the original's symbol and side, its own
       p, q and n = q x p, and the original's slot as its original. The original is marked
       as being replaced by the new slot. The side's room falls by q and the credit room by
       n. The last UserRefNum and the bucket change as for an Enter.
   * - order rejected, Cancel, control packet
     - none
   * - Order Accepted (a)
     - The order becomes open with q' = min(a, q) and n' = q' x p. The side's room rises by
       q - q' and the credit room by n - n'.
   * - Order Replaced, original's event
     - The original's q goes back to the side's room and its n to the credit room, and its
       slot is freed.
   * - Order Replaced, new order's event (m)
     - As Order Accepted with a = m.
   * - Order Canceled (d)
     - With d' = min(d, q), q falls by d' and n by d' x p. The side's room rises by d' and
       the credit room by d' x p.
   * - Order Executed (e)
     - With e' = min(e, q), q falls by e' and n by e' x p, and the charged notional rises by
       e' x p, so the credit room does not change. A buy raises P and the short room by e'. A
       sell of any kind lowers P by e' and raises the long room by e'.
   * - Order Rejected
     - q goes back to the side's room and n to the credit room, and the slot is freed. If the
       order replaces an original that is still valid and marked as being replaced by this
       slot, the mark is cleared, so the original can be replaced again.
   * - response that matches no order
     - counted as UNMATCHED, no other effect

A slot is freed when its order's q reaches 0 by any response, and when an Order Replaced or an
Order Rejected frees it. A freed slot is not valid, not open and not marked.

At and one past a limit
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Check
     - Passes at
     - Fails one past
   * - QTY
     - q = MAX_QTY
     - q = MAX_QTY + 1
   * - PRICE
     - p = PRICE_LO and p = PRICE_HI
     - p = PRICE_LO - 1 and p = PRICE_HI + 1
   * - NOTIONAL
     - q x p = MAX_NOTIONAL
     - q x p = MAX_NOTIONAL + 1
   * - POSITION
     - q equal to the room, which becomes 0
     - q one above the room. A room of 0 or less fails every order on its side.
   * - CREDIT
     - q x p equal to the credit room, which becomes 0
     - q x p one above
   * - RATE
     - a bucket of 1, which becomes 0
     - a bucket of 0

Rate limit
----------

While RATE_PERIOD is not 0, every session has a bucket of up to 65,535 tokens. A passed Enter
or Replace takes one token, and an order that finds the bucket empty is rejected as RATE. A
tick adds the session's RATE_REFILL to its bucket, which saturates at RATE_DEPTH. A tick is
applied before every event whose stamp is at or after its own. RATE_PERIOD values of 1 to 127
act as 128. Every write of RATE_PERIOD restarts the ticks from its completion cycle w, so a tick
that the earlier setting would have made in cycle w or later is not made. A
RATE_WRITE command sets the session's refill and depth and fills its bucket to the new depth.
With RATE_PERIOD at 0 there are no ticks, the RATE check is off and the buckets do not change.

Outputs
=======

Every order frame that ends after its input is in step ends exactly once, forwarded on o_tx or
dropped with one reject record on o_rej, and frames and records leave in the order of their
decisions. A rejected frame's beats are dropped when its record is taken, so a stalled reject
stream holds back the frames decided after it, and a stalled tx stream holds back the records.
Either stall fills the data buffer of 16 beats and then holds the order stream through
o_ord_tready. Each order frame holds one buffer beat for each of its first two beats, from the
beat's transfer until the beat leaves or the frame's record is taken. Outside reset,
o_ord_tready is high in every cycle except those that follow a cycle at whose end all 16 beats
were held. Responses and commands are decided through any output stall.

.. list-table:: Reject record, o_rej_tdata
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Contents
   * - [3:0]
     - reason
     - code of the failed check, 1 to 14
   * - [5:4]
     - session
     - the frame's tid
   * - [7:6]
     - reserved
     - 0
   * - [15:8]
     - packet type
     - frame byte 2
   * - [23:16]
     - message type
     - frame byte 3
   * - [31:24]
     - reserved
     - 0
   * - [63:32]
     - UserRefNum
     - frame bytes 4 to 7 when bytes 2 and 3 are 'U' and 'O' or 'U' and 'X', bytes 8 to 11
       when they are 'U' and 'U', and 0 for any other frame, well formed or not

Fields past the end of a short frame read as 0.

Registers
=========

The registers are on an APB slave with a 12-bit byte address and 32-bit data. Address bits
[1:0] are ignored. o_pready is high in every cycle outside reset, so every access completes in
its first access cycle. An access to an unmapped address, a write to a read-only register, and a
write to CMD or CMD_DATA while CMD_STATUS.BUSY is set complete with o_pslverr and have no
effect. A read of an unmapped address returns 0. i_pstrb and i_pprot are ignored, so a write
changes the whole register. Reserved bits read 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 18 8 14 46

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x47540100
     - identification
   * - 0x004
     - PARAM
     - RO
     - 0x80200804
     - [7:0] NUM_SES (4), [15:8] ways (8), [23:16] sets (32), [31:24] NUM_SLOT (128)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] KILL: every session is killed. [1] CNT_CLR: writing 1 clears every counter and
       the held word, reads 0.
   * - 0x00c
     - STATUS
     - RO
     - 0
     - [0] KILL_PIN: i_kill as sampled at the edge that starts the previous cycle. [1] ORD_SYNC, [2] RSP_SYNC: the input has
       ended its discard after reset. [3] IDLE: no frame is held in the data buffer or in
       progress on an input, and no event or command waits or is in the pipeline.
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] UNMATCHED, [1] RSP_LOST, [2] RSP_FORMAT, [3] KILL_PIN, [4] CMD_DONE, [5] REJECT
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - bits as IRQ_STATUS
   * - 0x018
     - RATE_PERIOD
     - RW
     - 0
     - [15:0] cycles between rate ticks, 0 turns the rate check off
   * - 0x020
     - CMD
     - RW
     - 0
     - [3:0] OP, [15:8] INDEX, [25:24] SESSION. A write starts the command.
   * - 0x024
     - CMD_STATUS
     - RO
     - 0
     - [0] BUSY, [1] VALID, [7:4] RESULT of the last command
   * - 0x040 + 4j
     - CMD_DATA(j)
     - RW
     - 0
     - command data word j, j = 0 to 7
   * - 0x100 + 4s
     - SES_CTRL(s)
     - RW
     - 0
     - [0] ENABLE, [1] KILL of session s, s = 0 to 3
   * - 0x800 + 8k
     - CNT_LO(k)
     - RO
     - 0
     - counter k, bits [31:0]
   * - 0x804 + 8k
     - CNT_HI(k)
     - RO
     - 0
     - the held word

STATUS shows live values. ORD_SYNC and RSP_SYNC are 0 from reset until their input's first
tlast. IDLE reads 1 in the first cycle after reset. The value of a SES_CTRL, CTRL.KILL or RATE_PERIOD write applies to orders stamped in the
write's completion cycle and later. o_irq is a register that follows the OR of IRQ_STATUS AND
IRQ_ENABLE one cycle later. IRQ_STATUS bits are set by their events and cleared by writing 1,
and an event in the cycle of the clear leaves its bit set.

.. list-table:: Interrupt causes
   :header-rows: 1
   :widths: 16 84

   * - Bit
     - Set when
   * - UNMATCHED
     - a response event matches no order, or its quantity is above the order's reserved
       quantity
   * - RSP_LOST
     - a response frame is lost because the response queue is full
   * - RSP_FORMAT
     - a response frame is malformed
   * - KILL_PIN
     - STATUS.KILL_PIN rises. The bit reads 1 from the next cycle.
   * - CMD_DONE
     - a command ends
   * - REJECT
     - an order frame is rejected

Commands
--------

Software reaches the symbol keys, the limits, the symbol state, the order table and the
session's credit, refnum and rate settings through commands. It writes the command's data into
CMD_DATA and then writes CMD, whose write is the command's stamp. BUSY is set from the next cycle
until the command has been decided in stamp order, and then RESULT, VALID and, for a read, the
data are written and CMD_DONE is set. With the gate otherwise idle, a command written in cycle t
shows BUSY clear from cycle t + 10. A command that fails changes nothing. A read returns the
state after every event with an earlier stamp, so it is exact in mid-traffic.

.. list-table:: Commands
   :header-rows: 1
   :widths: 6 18 76

   * - OP
     - Name
     - Action
   * - 1
     - SYM_ADD
     - Adds the symbol of DATA0 and DATA1 at index INDEX. Fails HASH unless INDEX / 8 is the
       symbol's set, WAY_USED if the index is valid, and DUPLICATE if another valid way of the
       set holds the same 8 bytes. The index becomes valid with every limit 0, HALTED set,
       P = 0 and both rooms 0.
   * - 2
     - SYM_DEL
     - The index is no longer valid, so Enters of its symbol fail UNKNOWN. Its limits and
       state are kept for its open orders, whose responses still apply.
   * - 3
     - LIMIT_WRITE
     - Writes the limits of INDEX from DATA0 to DATA7. The long room moves by the change of
       MAX_LONG and the short room by the change of MAX_SHORT. Fails NO_SYMBOL if the index
       is not valid, and RANGE if DATA4 bit 31 is set or a room would leave its range.
   * - 4
     - POS_WRITE
     - Sets P of INDEX to DATA1:DATA0 bits [39:0]. The long room moves by P - P' and the
       short room by P' - P. Fails NO_SYMBOL, or RANGE if P' or a room would leave its range.
   * - 5
     - ORDER_LOAD
     - Loads an open order into session SESSION at the slot of the UserRefNum in DATA0, with
       the symbol index and side of DATA1, price DATA2 and quantity DATA3. It is reserved as a
       passed Enter is, in the open state, with no check, and the last UserRefNum and bucket do
       not change. Fails NO_SYMBOL, SLOT_USED if the slot is valid, or RANGE if the quantity
       is 0, quantity x price is 2^63 or more, or a room or the credit room would leave its
       range.
   * - 6
     - CREDIT_LIMIT
     - Sets the credit limit of SESSION to DATA1:DATA0. The credit room moves by the change.
       Fails RANGE if bit 63 or 62 is set or the credit room would leave its range.
   * - 7
     - CREDIT_ADJUST
     - Adds DATA1:DATA0, a signed 64-bit amount, to the charged notional of SESSION and takes
       it from the credit room. A positive amount charges notional already used, and a
       negative one gives credit back. Fails RANGE if the charged notional would fall below 0
       or the credit room would leave its range.
   * - 8
     - REFNUM_WRITE
     - Sets the last UserRefNum of SESSION to DATA0.
   * - 9
     - RATE_WRITE
     - Sets RATE_REFILL of SESSION to DATA0 [15:0] and RATE_DEPTH to [31:16], and fills the
       bucket to the depth.
   * - 10
     - READ_SYM
     - Returns the key, P and rooms of INDEX. VALID is the index's valid bit.
   * - 11
     - READ_LIMITS
     - Returns the limits of INDEX. VALID as READ_SYM.
   * - 12
     - READ_ORDER
     - Returns the order in slot INDEX [6:0] of SESSION. VALID is the slot's valid bit.
   * - 13
     - READ_SES
     - Returns the credit, last UserRefNum and bucket of SESSION. VALID is 1.
   * - 14
     - ORDER_DROP
     - Acts on the order of SESSION with the UserRefNum in DATA0 as an Order Rejected would,
       releasing its reservation and freeing its slot. Fails NO_ORDER if no order matches. It
       lets software drop an order that it loaded or that the exchange never received.

Any other OP fails BAD_OP. RESULT codes are 0 OK, 1 BAD_OP, 2 HASH, 3 WAY_USED, 4 NO_SYMBOL,
5 SLOT_USED, 6 RANGE, 7 DUPLICATE and 8 NO_ORDER. The ranges are those of Orders and limits:
-2^38 to 2^38 - 1 for P and the rooms, and -2^62 to 2^62 - 1 for the credit room. A read that
finds VALID 0 returns all data words 0, and every data word that a read does not name is
written 0. Commands other than reads leave CMD_DATA as written. Keys are held with the first
byte of the symbol in the most significant bits of DATA0. Values of 40 bits are returned
sign-extended over two words, low word first.

.. list-table:: Command data
   :header-rows: 1
   :widths: 20 80

   * - Command
     - DATA0 to DATA7
   * - SYM_ADD, READ_SYM
     - DATA0 symbol bytes 0 to 3, DATA1 bytes 4 to 7. READ_SYM also returns DATA2 and DATA3
       P, DATA4 and DATA5 the long room, DATA6 and DATA7 the short room.
   * - LIMIT_WRITE, READ_LIMITS
     - DATA0 MAX_QTY, DATA1 PRICE_LO, DATA2 PRICE_HI, DATA3 and DATA4 MAX_NOTIONAL (63 bits),
       DATA5 MAX_LONG, DATA6 MAX_SHORT, DATA7 [0] HALTED and [1] SHORT_OK. All unsigned.
   * - POS_WRITE
     - DATA0 and DATA1, P' in bits [39:0] as a signed value. Bits [63:40] are ignored.
   * - ORDER_LOAD
     - DATA0 UserRefNum, DATA1 [7:0] symbol index and [9:8] side (0 'B', 1 'S', 2 'T',
       3 'E'), DATA2 price, DATA3 quantity
   * - CREDIT_LIMIT, CREDIT_ADJUST
     - DATA0 bits [31:0], DATA1 bits [63:32]
   * - REFNUM_WRITE, ORDER_DROP
     - DATA0 UserRefNum
   * - RATE_WRITE
     - DATA0 [15:0] refill, [31:16] depth
   * - READ_ORDER
     - DATA0 UserRefNum, DATA1 [7:0] symbol index, [9:8] side, [16] open, [17] being
       replaced, [18] has an original, [30:24] original slot. DATA2 price, DATA3 q, DATA4 and
       DATA5 n, DATA6 [6:0] the slot that replaces it.
   * - READ_SES
     - DATA0 and DATA1 credit limit, DATA2 and DATA3 credit room, DATA4 and DATA5 charged
       notional, DATA6 last UserRefNum, DATA7 [15:0] bucket

Symbol hash
-----------

A symbol's set is a function of its 8 bytes b0 to b7, in frame order. For each byte,
x_i = (b_i XOR (b_i >> 5)) AND 0x1F. The set is the XOR of x_i rotated left by (i mod 5)
within 5 bits, over i = 0 to 7. Software places a symbol at index set x 8 + way, in a way that
is not valid, and keeps its own map of the ways it has used. A symbol whose set has no free way
cannot be added. The register header gives the function in C.

Counters
--------

Counters are 64 bits wide and count from reset or the last CNT_CLR. A read of CNT_LO(k) returns
bits [31:0] of counter k and copies bits [63:32] into a held word shared by all counters. A
read of any CNT_HI returns the held word, so software reads CNT_LO(k) and then CNT_HI(k) with
no other CNT_LO read between. A counter includes an event from the second cycle after the
event's cycle, so a counter read that completes two or more cycles after a STATUS read that
returned IDLE includes every frame and event that ended before that STATUS read. Whether an event
within two cycles of a CNT_CLR write is counted after the clear is free. Each session has 29
counters, k = 32s + i, and the gate has 6 global ones, k = 128 + i. Counters with i from 29 to
31 of a session are not mapped.

.. list-table:: Session counters, k = 32s + i
   :header-rows: 1
   :widths: 8 18 74

   * - i
     - Name
     - Counts, for frames and events of session s
   * - 0
     - FRAMES
     - order frames ended after the input was in step. Once the gate is idle, FRAMES is the
       sum of counters 1 to 18.
   * - 1 to 4
     - FWD_ENTER, FWD_REPLACE, FWD_CANCEL, FWD_CONTROL
     - frames forwarded, by kind
   * - 4 + r
     - REJ_FORMAT to REJ_RATE
     - frames rejected with reason code r, r = 1 to 14
   * - 19 to 23
     - RSP_ACCEPTED, RSP_REPLACED, RSP_CANCELED, RSP_EXECUTED, RSP_REJECTED
     - well-formed response frames of each type, matched or not
   * - 24
     - RSP_OTHER
     - well-formed response frames of other types and other SoupBinTCP packets
   * - 25
     - RSP_FORMAT
     - malformed response frames
   * - 26
     - RSP_LOST
     - response frames lost for want of queue room
   * - 27
     - RSP_UNMATCHED
     - response events that matched no order (an Order Replaced can count two)
   * - 28
     - RSP_EXCESS
     - response events whose quantity was above the order's reserved quantity

.. list-table:: Global counters, k = 128 + i
   :header-rows: 1
   :widths: 8 18 74

   * - i
     - Name
     - Counts
   * - 0
     - ORD_RESYNC
     - discards of the order input after reset
   * - 1
     - RSP_RESYNC
     - discards of the response input after reset
   * - 2
     - TX_STALL
     - cycles with o_tx_tvalid high and i_tx_tready low
   * - 3
     - REJ_STALL
     - cycles with o_rej_tvalid high and i_rej_tready low
   * - 4
     - ORD_STALL
     - cycles outside reset with o_ord_tready low
   * - 5
     - COMMANDS
     - commands ended, whatever their result

Errors and outcomes
===================

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition
     - Outcome
   * - order frame malformed (tkeep, over two beats, lengths, packet or message type, side)
     - rejected FORMAT, record, REJ_FORMAT
   * - any other check fails
     - rejected with its code, record, REJ counter of the code
   * - response frame breaks a tkeep rule, has F < 3, a packet length other than F - 2, or
       F below its message's fixed length
     - RSP_FORMAT and its interrupt bit, no state change
   * - response of another type, or another SoupBinTCP packet
     - RSP_OTHER, no state change
   * - response event matches no order
     - RSP_UNMATCHED and the UNMATCHED bit, no state change
   * - response quantity above the reserved quantity
     - applied as the reserved quantity, RSP_EXCESS and the UNMATCHED bit
   * - response frame finds the response queue full (32 frames), beyond the input contract
     - the frame is lost, RSP_LOST and its bit. Its reservation stays, so the reserved
       exposure stays above the exchange's and no limit can be passed.
   * - command fails
     - RESULT gives the code, no state change
   * - APB access to an unmapped address, write to a read-only register, or a CMD or
       CMD_DATA write while BUSY
     - o_pslverr, no effect

Reset
=====

Reset clears every register and counter, disables every session, makes every symbol index and
every slot invalid, and empties the data buffer, the queues and the pending command. Frames
that were buffered or decided are neither forwarded nor recorded, and a response frame in
progress is lost. A frame whose first beat has left on o_tx is not completed, so the receiver
of o_tx must be reset with the gate or discard a partial frame.

.. list-table:: Port state in reset and in the first cycle after reset
   :header-rows: 1
   :widths: 30 22 48

   * - Port
     - In a reset cycle
     - From the first cycle after reset
   * - o_ord_tready
     - low
     - high, and beats are taken and discarded up to and including the first with tlast
   * - i_rsp_*
     - ignored
     - beats are discarded up to and including the first with tlast
   * - o_tx_tvalid, o_rej_tvalid
     - low
     - low until a decision
   * - o_pready
     - low
     - high, so an APB access completes in the first cycle
   * - o_pslverr, o_irq
     - low
     - low until set by an access or an interrupt
   * - i_kill
     - synchronizer cleared
     - sampled from the edge that starts the first cycle after reset. If the pin is high,
       STATUS.KILL_PIN reads 1 from the second cycle after reset and IRQ_STATUS.KILL_PIN from
       the third.

A frame in progress at reset cannot be parsed from its middle, and the gate cannot tell a
first beat from a later one. After reset each input therefore discards every beat up to and
including the first with tlast and counts one RESYNC at that tlast. A frame whose first beat
comes in the first cycle after reset is discarded too, with no record. An APB access whose
setup phase falls in reset completes after reset with o_prdata 0 and has no effect. An access
whose setup phase is in the first cycle after reset completes normally and sees the reset
values. A command written in that cycle runs normally. Every order is rejected as SESSION until
its session is enabled.

Restore after reset
-------------------

The gate forgets every order at reset while the exchange may still hold some of them, so
software must restore the state before it enables a session. Until then Enters and Replaces of
the session are rejected as SESSION, and control packets pass, so the session can log in. The
exchange can fill orders while the state is restored, and the responses keep arriving, so
every value that software writes for a session is taken from one snapshot of its own books at
one point of the session's response stream.

#. Add every symbol (SYM_ADD), and write its limits (LIMIT_WRITE) and its position as of the
   snapshot (POS_WRITE).
#. For every session, write its credit limit (CREDIT_LIMIT), charge the notional of its
   executions up to the snapshot at their orders' prices (CREDIT_ADJUST), write its rate
   settings (RATE_WRITE) when RATE_PERIOD is used, and write a last UserRefNum at least as
   high as any UserRefNum the session has used (REFNUM_WRITE).
#. Load every order whose fate at the snapshot is open or unknown, with its open quantity at
   the snapshot (ORDER_LOAD). Frames that the host sent shortly before the reset may have left
   the gate, so they count as unknown. Software drops with ORDER_DROP an order that it later
   learns the exchange never held.
#. Set SES_CTRL.ENABLE, with KILL clear.

A response after the snapshot that the gate takes before its order is loaded is unmatched.
Its fill is then missing from both P and the loaded quantity, so the room of the order's side
and the credit room stay exact and the other room stays low, never high.

Instead of loading its open orders, software can have them cancelled. It enables the session
with SES_CTRL.KILL set, in which state only Cancels pass, sends a Cancel for each, and waits for
the last response of each. It then writes P and charges the executions again from a snapshot
taken after those responses, and clears KILL.

Where events meet
=================

Events meet on a symbol, a slot or a session only in stamp order, and every outcome below
follows from that order and the rules above.

.. list-table:: Meeting events
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A Replace and an Order Executed of its original, either order
     - Executed first: a partial fill lowers the original's q and the Replace is checked as
       usual, and a full fill frees the original, so the Replace fails UNKNOWN. Replace first:
       it passes on its own checks, and the fill then lowers the original's q or frees it.
   * - A Replace and an Order Canceled of its original
     - As with Order Executed, without the position.
   * - A Replace and an Order Rejected of its original
     - Rejected first: the original is freed and the Replace fails UNKNOWN. Replace first: it
       can pass, and the original is then freed. The new order stays reserved until its own
       response.
   * - A Replace right behind its original's Enter, in the next cycle
     - The Replace is decided on the state the Enter left. If the Enter passed, the Replace is
       checked with the original's symbol and side. If it was rejected, the Replace fails
       UNKNOWN, unless an older order with the same UserRefNum is valid in the slot, in which
       case that order is the original.
   * - Order Replaced, and an Executed of its original before it
     - The original's event releases the q left after the fill, never the q before it.
   * - Order Replaced, and an order on the same symbol with the same stamp
     - Both response events are decided first, so the order sees the released room.
   * - Order Replaced whose original was freed before it
     - The original's event is unmatched. The new order's event opens the new order.
   * - Two Replaces of one original
     - The second fails UNKNOWN while the first is pending. After an Order Rejected of the
       first, the original can be replaced again.
   * - An Order Rejected of a replacement whose original has been freed and its slot reused
     - The new occupant's mark is not touched, because it is not marked as being replaced by
       the rejected order's slot.
   * - A response for an order that is still in the pipeline or the data buffer
     - A response with an earlier stamp than the order's is unmatched. With a later stamp it
       applies to the order as decided, whether or not its beats have left.
   * - A response and an order on the same slot or symbol with the same stamp
     - The response is decided first. An Order Canceled, Executed or Rejected that frees a
       slot lets an Enter of the same stamp take it.
   * - Orders of two sessions on one symbol
     - They share the symbol's rooms and position in stamp order. Each session's credit room
       is its own.
   * - Two orders on one symbol in consecutive cycles
     - The second is decided on the rooms that the first left.
   * - A LIMIT_WRITE, POS_WRITE or SYM_DEL of a symbol, and an order on that symbol
     - An order stamped in the command's cycle or later sees the command's effect, and an
       earlier one does not. A lowered limit leaves the reservations in place and can make a
       room negative.
   * - A CREDIT_LIMIT or CREDIT_ADJUST and an order of the session
     - As for a limit write, by stamp.
   * - A SES_CTRL write that kills or disables a session, and an order's last beat
     - An order whose last beat is taken in the write's completion cycle or later is rejected.
       One taken a cycle earlier is decided on the old setting and can still be forwarded.
   * - An i_kill edge and an order's last beat
     - An order stamped t is rejected as KILL when the pin was high at the edge that starts
       cycle t. A Cancel passes either way.
   * - A kill and frames already decided
     - Frames decided before the kill still leave, at most the 16 beats in the data buffer.
   * - A rate tick and an order with the same stamp
     - The tick is applied first.
   * - A command and an order or response with the same stamp
     - The response is decided first, then the command, then the order.
   * - An ORDER_LOAD and a response for that order
     - A response stamped before the load is unmatched.
   * - An Enter whose slot holds an open order
     - Rejected as SLOT. The host skips that UserRefNum.
   * - A Replace whose new UserRefNum has the original's slot
     - Rejected as SLOT, because the original is valid.
   * - An Enter that repeats the UserRefNum of an open order, followed by a response or
       Replace for that order
     - The Enter is rejected (REFNUM or SLOT), and the response or Replace applies to the open
       order.
   * - A Cancel for an order the gate does not hold
     - Forwarded. The exchange's answer, if any, is unmatched.
   * - A SYM_ADD of a symbol that another valid way of its set already holds
     - Refused as DUPLICATE, so every symbol has at most one index.
   * - A fill at the exchange while the state is restored after reset
     - Applied if its order is loaded before the response's stamp, and otherwise unmatched,
       which leaves the rooms exact or low (see Restore after reset).
   * - A SYM_ADD at an index whose old orders are still open
     - Refused as WAY_USED while the index is valid. After a SYM_DEL the add is accepted and
       resets the index's state, so responses of the old orders then move the new symbol's
       rooms. Software must not reuse an index while its orders are open.
   * - An order exactly at a limit, and one past it
     - It passes at the limit and fails one past it, for every limit (see At and one past a
       limit). A room or credit room taken to exactly 0 fails every later order on it until a
       release.
   * - A write of 1 to an IRQ_STATUS bit in the cycle of the bit's event
     - The bit stays set.

Performance
===========

The targets below are the specification's.

.. list-table:: Targets
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Figure
   * - no breach
     - 4 sessions and 256 symbols. A host model sends Enter, Replace and Cancel at random, a
       fifth of them at or one past a limit, some with unknown symbols, stale UserRefNums and
       busy slots. An exchange model accepts, rejects, fills in parts, cancels and replaces
       after 50 to 2,000 cycles. Over 200,000 orders on fixed seeds: at every step every
       symbol's and session's exposure in the exchange model, counting every open order as
       filled and every order and execution at the order's own price, is within its limits. Every forwarded frame and every reject reason equals the
       reference model's. Rooms, positions, credit and open orders read by commands at the
       end equal the model's.
   * - latency
     - A passed order's first beat leaves at most 12 cycles after its last beat was taken,
       and a rejected order's record at most 12 cycles after, with the gate otherwise idle and
       both outputs ready.
   * - throughput
     - One-beat orders at one a cycle and no responses: one decision a cycle and no stall of
       o_ord_tready. With a response every 4 cycles, a fifth of them Order Replaced: at least
       0.65 orders a cycle.
   * - kill
     - No Enter or Replace of a session stamped at or after the completion of the APB write
       that kills it is forwarded, and none at all stamped at or after the first edge at which
       i_kill is sampled high. Cancels still pass. Frames decided before the kill may still
       leave, at most the 16 beats in the data buffer.
   * - back-pressure
     - tx ready in 50% of cycles at random and stalled for 10,000 cycles, and the same for
       rejects: nothing lost, reordered or duplicated, and no deadlock.
   * - errors
     - 1% of order frames and 1% of response frames malformed in each class: each rejected or
       counted once, and the no-breach target holds for the rest.
   * - clock
     - 425 MHz at the ASAP7 slow corner.
