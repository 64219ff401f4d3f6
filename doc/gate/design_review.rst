=================================
Benitoite risk gate design review
=================================

The risk gate's architecture was checked against the requirements by working concrete cases
through it (events that meet on one symbol, slot or session, full queues and buffers, stalled
outputs, resets with orders open at the exchange) and by recomputing its budgets. Rows GR1 to
GR5 were found before the specification was written. Rows GR6 to GR15 were found while the
interface and architecture were specified, by working the same kind of cases through the
pipeline stage by stage, and row GR16 by the protocol model of the event pipeline run on the
specified architecture. Rows GR17 to GR31 come from a review of the draft interface and
architecture by a reviewer who worked cases through the text alone. Every fix is part of the Benitoite risk gate interface and
architecture.

The gate has no RTL yet. The covering tests named here are to be written with the
verification work, and none of them exists yet, so the last column says what is planned.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 31 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - GR1
     - Credit limit 2,000. Enter O1 buy 100 at 10 (room 1,000), Replace O1 by O2 100 at 10
       (room 0), Executed O1 30 at stamp t, Order Replaced (O1, O2) at t + 4. The Replaced
       event read O1's open quantity 100 for the multiplier before the write of 70 landed, so
       it releases 1,000 instead of 700. Another 100 at 10 passes and the exchange's exposure
       reaches 2,300. The same cause lets a Replace one or two cycles behind its original's
       Enter read the slot's previous symbol and write its room into the new one.
     - serious
     - Each order entry keeps its reserved notional as a full value, so every release is a
       select of a forwarded value or a message quantity times the order's fixed price. The
       symbol index and side from the order table reach the read of the limits and symbol
       state (completed by GR6).
     - t_gr1_replaced_after_fill, t_gr1_replace_behind_enter
   * - GR2
     - An Enter of session 0 is taken at cycle c - 1 and the APB write that kills session 0
       completes at c. In stamp order the Enter is decided first and passes, and with tx
       stalled it can leave at any later time, against a target that said nothing of the
       session is forwarded after the write.
     - serious
     - The kill target is stated by stamp. No Enter or Replace stamped at or after the kill is
       forwarded, and frames decided before it may still leave, at most the 16 buffered
       beats.
     - t_gr2_kill_stamp, t_kill
   * - GR3
     - Maximum long 1,000 and O1 buy 800 open at the exchange. The gate is reset, software
       reloads limits, position 0 and credit and enables the session. Enter buy 1,000 passes
       and both fill to a position of 1,800. O1's fills return unmatched and never reach the
       position.
     - serious
     - The ORDER_LOAD command loads an open order (slot, symbol, side, price, open quantity)
       with its reservation. The interface requires software to load every order still open
       at the exchange, or have it cancelled there, before it enables a session.
     - t_gr3_restore, t_reset_traffic
   * - GR4
     - A response every 4 cycles with a fifth of them Order Replaced is 0.30 events a cycle,
       leaving exactly 0.70 decisions for orders, so a target of 0.7 orders a cycle is the
       ceiling and any finite run misses it.
     - serious
     - The target is at least 0.65 orders a cycle. Order Replaced stays two events.
     - t_throughput_rsp
   * - GR5
     - With i_rej_tready low and the reject queue full, Enter X (buy 500, stamp 100, long room
       400) waits, Canceled O1 200 (stamp 104) is decided and raises the room to 600, and X
       then passes. The reference model in stamp order rejects X. Holding responses instead
       would overflow the response queue during a 10,000-cycle stall. i_kill sampled at
       decision time has the same problem.
     - serious
     - The pipeline never waits for output room. A 16-entry decision queue cannot overflow,
       because every decided frame still holds buffer beats, and output stalls hold orders
       back through o_ord_tready alone. The kill inputs are taken for each order's stamp.
     - t_gr5_rej_stall, t_backpressure
   * - GR6
     - Enter O1 buy 100 of symbol A into slot 1, whose previous order was on symbol B, and
       Replace O1 by O2 picked in the next cycle. The Replace reads the limits and symbol
       state at R3 while the Enter is still in R4, so no decision exists yet to forward, and
       it reads slot 1's old symbol B. It is checked against B's limits and reserves in B's
       long room, while O2's entry and every later release name A, so A's room is released
       by 100 that it never reserved.
     - serious
     - R3 takes the symbol index, side and price from an Enter, Replace or ORDER_LOAD in
       flight that creates the slot with the same UserRefNum, as if it passes. When the guess proves wrong
       at D (that creator was rejected and an older order with the UserRefNum is valid), the
       event and everything behind it are picked again from a replay buffer, so outcomes stay
       those of stamp order.
     - t_gr6_replace_behind_enter, t_gr6_replay, the pipeline model
   * - GR7
     - Limit writes are configuration events, and the limits are read at R3. A write of
       MAX_QTY from 1,000 down to 100 decided at cycle d, and an Enter of 500 stamped one cycle
       after it, which read the old word at R3 in cycle d - 2, pass QTY. A lowered MAX_LONG
       that does not also move the long room lets a buy up to the old limit pass.
     - serious
     - SYM_ADD, SYM_DEL and LIMIT_WRITE write the macros at their decision and the merge then
       picks nothing for 5 cycles, so every later event reads the new word. A limit write
       reads the old word at R3 and moves the long and short rooms by the change.
     - t_gr7_limit_write, t_limit_meet
   * - GR8
     - A host sends a malformed frame of 20 beats. The data buffer fills at beat 16,
       o_ord_tready falls, the frame's tlast can never be taken, and no decision frees a
       beat, so the order path deadlocks.
     - serious
     - Only a frame's first two beats are stored. Later beats are taken and dropped, and the
       frame is rejected as FORMAT at its tlast.
     - t_gr8_long_frame, t_errors
   * - GR9
     - The symbol keys are two one-port macros with no write mask, four ways to a word.
       Software adds AAPL in way 0 of a set and then another symbol of that set in way 1. A
       write of the new way clears way 0's key, and every Enter of AAPL fails UNKNOWN.
     - minor
     - SYM_ADD reads the set at R1 and writes the merged word at D.
     - t_gr9_same_set
   * - GR10
     - The rate buckets are refilled by time. With the bucket at 0 and a refill at cycle
       1,000, an Enter stamped 998 that waits behind a backlog is decided at 1,005 after the
       refill and passes, while the reference model, in stamp order, rejects it as RATE.
     - minor
     - Rate ticks are stamped and applied before every event with a later or equal stamp.
     - t_gr10_rate_tick
   * - GR11
     - O1 is replaced by O2 and then fully executed, which frees slot 1. The host enters
       O129 in slot 1 and replaces it by O3, which marks slot 1. The exchange then rejects O2,
       and a rule that clears the mark of O2's original slot clears O129's, so a second
       Replace of O129 passes while O3 is pending.
     - minor
     - Each slot keeps the slot that replaces it, and a Rejected clears the original's mark
       only when that slot is its own.
     - t_gr11_reused_original, the lifecycle model
   * - GR12
     - An order is accepted with order state 'D' (accepted and cancelled at once) and the
       exchange sends nothing more for it. Its reservation is never released, and over a
       trading day such orders use up the credit room.
     - minor
     - A dead Order Accepted or Order Replaced is taken as a quantity of 0, which frees the
       slot.
     - t_gr12_dead_accept
   * - GR13
     - Responses arrive at the tap's contract, all Order Replaced, 0.5 events a cycle, while
       software writes configuration registers back to back, one event every 2 cycles. With
       orders waiting too, demand is above one decision a cycle, the response queue grows
       without bound, and responses are lost although the tap meets its contract.
     - minor
     - Commands run one at a time behind BUSY. The interface states that nothing is lost
       with at most one command every 32 cycles, and a loss leaves the reservation in place.
     - t_gr13_rsp_commands
   * - GR14
     - A response frame of three beats has idle cycles between its beats, first beat at cycle
       100 and last at 110. Stamped at its arrival (the first beat), it cannot be formed
       before its last beat and reaches the merge at 113, while an order stamped 105 has
       already been decided, although the response's stamp puts it first.
     - minor
     - A response is stamped with the cycle of its last beat, as an order is.
     - t_gr14_rsp_gaps
   * - GR15
     - Reset is asserted after the first beat of a forwarded two-beat frame has left on o_tx
       and before its second. The transmit engine holds half a frame, and if it takes the
       next frame after reset as the rest, the exchange receives a corrupt message.
     - minor
     - The interface states that a frame cut by reset is not completed, and that the
       receiver of o_tx is reset with the gate or discards its partial frame.
     - t_reset_traffic
   * - GR16
     - Found by the protocol model of the event pipeline in the replay of GR6. Order 1 (buy 1)
       is open on symbol S with no long room left. A stale Enter repeats UserRefNum 1 on
       symbol T at stamp t, an Order Canceled of order 1 at t + 1 takes T from it and replays
       at D, and Enter 3 (buy 1 on S, stamp t + 7) is picked in the replay's cycle. Dropping
       only R1 to R5 lets Enter 3 enter R1 ahead of the older events sent again, so it is
       decided before the Canceled and rejected as POSITION, where stamp order passes it.
     - serious
     - The event picked in the replay's cycle is dropped too and sent again behind the others,
       and the replay buffer holds seven events.
     - t_model_replay_pick, the pipeline model
   * - GR17
     - A stale Enter X repeats UserRefNum 1 of order O1 (symbol S) with symbol T at stamp s, an
       Order Executed of UserRefNum 1 follows at s + 1, a LIMIT_WRITE of T lowering MAX_QTY
       from 1,000 to 100 at s + 2, and an Enter of 500 on T at s + 6. The Executed replays and
       drops the LIMIT_WRITE, which is sent again at s + 12 after its pause has run out. The
       Enter, picked at s + 13, reads the old limits at R3 and passes QTY, where stamp order
       rejects it.
     - serious
     - A command that pauses the merge pauses it again when a replay sends it again. It is
       always the last event dropped, and the wait bound takes 5 more cycles for it.
     - t_gr17_replay_limit_write
   * - GR18
     - One-beat orders at one a cycle with both outputs ready. The output unit took the next
       decision only in the cycle after the previous frame left, so frames left every other
       cycle, the buffer filled near cycle 20 and o_ord_tready fell in every other cycle,
       against one decision a cycle and at least 0.65 orders a cycle.
     - serious
     - The output register is loaded with the next decision's first beat or record in the
       cycle in which the previous frame's last beat or record is taken.
     - t_throughput, t_throughput_rsp
   * - GR19
     - Maximum long 1,000 and O1 buy 800 open at the exchange. After a reset in mid-traffic
       software writes P = 0 and cancels O1 with KILL set, but the exchange fills O1 for 800
       before the Cancel arrives. The fill is unmatched and no Order Canceled comes, so once
       KILL is cleared a buy of 1,000 passes. With a load instead, a fill of 300 taken before
       the load of the remaining 500 leaves the long room at 500 against a true 200.
     - serious
     - The restore sequence takes every position, charge and loaded quantity from one snapshot
       at one point of the response stream, loads every order whose fate is unknown, and after
       cancelling writes P and the charges again from a later snapshot. ORDER_DROP removes an
       order loaded in doubt.
     - t_gr19_restore_fill, with the fill at every cycle of the sequence
   * - GR20
     - RATE_PERIOD 128, refill 1, depth 10, bucket 0. An order at s - 2, a tick at s - 1 and
       Enters E and F of the session at s and s + 1. D applies the tick by itself in s + 8
       while E in R5 has counted it in its refill sum, so E adds it again, E and F both pass,
       and stamp order rejects F as RATE.
     - serious
     - R5 forms the multiples of the refill, and D picks the multiple from the ticks still
       waiting in its own cycle.
     - t_gr20_tick_alone
   * - GR21
     - A stale Enter with UserRefNum 1 and symbol T, then a Replace of original 1 to new
       UserRefNum 2, which repeats a valid order's, then an Order Executed of UserRefNum 2.
       The Replace replays, and the Executed, dropped behind it, replays again on its second
       pass, which an assertion that every replayed event is decided at its second pass
       rejects although the outcome is right.
     - minor
     - The assertion covers only the event that triggers a replay. Each rejected creator
       causes at most one replay, so the wait bound holds.
     - t_gr21_second_replay
   * - GR22
     - SYM_ADD of "ABC" at way 0 and again at way 3 of its set both succeed. With MAX_QTY 100
       at one index and 1,000 at the other, the interface did not say which applies to an
       Enter of 500, so the reference model could not decide it.
     - minor
     - SYM_ADD fails DUPLICATE when another valid way of the set holds the symbol.
     - t_gr22_duplicate_key
   * - GR23
     - i_kill high through reset. The text said KILL_PIN rises in the second cycle after reset
       without defining the reset cycles, and one reading puts the rise a cycle later.
     - minor
     - The interface defines the reset cycle and the first cycle after reset, and states
       STATUS.KILL_PIN from the second cycle and its interrupt bit from the third.
     - t_gr23_kill_at_reset
   * - GR24
     - RATE_PERIOD 128 written at cycle 0 and again at 256, with an Enter stamped 256 and an
       empty bucket. The tick at 256 from the first write was neither kept nor dropped by the
       text, so the Enter could pass or fail RATE.
     - minor
     - A write restarts the ticks from its completion cycle w, and no tick of the earlier
       setting is made in cycle w or later.
     - t_gr24_rate_rewrite
   * - GR25
     - A credit room of -10 and a CREDIT_ADJUST of 2^63 - 1 wrap the room to about 2^63, and
       a POS_WRITE of 2^39 - 1 after a lowered MAX_LONG wraps a long room to about +2^39, so
       every later order passes.
     - minor
     - Commands fail RANGE when P or a room would leave -2^38 to 2^38 - 1 or the credit room
       -2^62 to 2^62 - 1. Executions go to a charged notional that CREDIT_ADJUST may not take
       below 0, so no event can then wrap a value.
     - t_gr25_command_range
   * - GR26
     - The host repeats the UserRefNum of a pending order with another symbol right before
       each response for it. Every response takes the stale Enter's symbol and replays, 9
       slots per 4 cycles, and the response queue overflows within the tap's contract.
     - minor
     - Speculation passes over an Enter or Replace whose UserRefNum is not above the last
       one, because it will fail REFNUM. Replays then need a loaded order above the last
       UserRefNum, which the restore sequence rules out.
     - t_gr26_stale_refnum_rate
   * - GR27
     - The credit room gains n - a x p at an Order Accepted right behind a decision of the
       same session, a three-operand add after the forward select, estimated at 2.4 ns
       against 2.353 ns, where the budget counted one add.
     - minor
     - The budget shows the path. The decision loop is synthesized alone before its RTL, and
       the architecture gives the restructure if it does not close.
     - synthesis of the decision loop
   * - GR28
     - READ_SYM returns the key, but no stage read the key macro for it.
     - minor
     - READ_SYM reads the key set at R1 and keeps way INDEX mod 8.
     - t_gr28_read_sym
   * - GR29
     - A sell of 100 at 10 fills at 12. The gate charges 1,000, the order's price, and the
       exchange model counted 1,200 against a credit limit of 1,000, so the no-breach check
       failed on a correct gate.
     - minor
     - The no-breach target counts orders and executions at each order's own price.
     - t_no_breach
   * - GR30
     - One-beat orders and responses until cycle T and then nothing. About 20 cycles of
       decisions remain after T, and more after replays or with tx stalled, so counts read 16
       idle cycles after T were not exact as the text claimed.
     - minor
     - STATUS.IDLE shows the inputs, buffer, queues and pipeline empty, and counts are exact
       two cycles after IDLE is read as 1.
     - t_gr30_counts_idle
   * - GR31
     - MAX_NOTIONAL 2^64 - 1 and an Enter of 2^32 - 1 at 2^32 - 1. Its notional is negative in
       64-bit two's complement, so it passes CREDIT and raises the credit room. An ORDER_LOAD of
       the same values does the same.
     - serious
     - MAX_NOTIONAL is 63 bits, and ORDER_LOAD fails RANGE at a notional of 2^63 or more, so
       every notional is below 2^63.
     - t_gr31_notional_width

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Budget
     - Figure
     - Arithmetic
   * - latency
     - 11 of 12 cycles
     - last beat at t, event at t + 1, queue t + 2, pick t + 3, R1 to R5 t + 4 to t + 8,
       decision t + 9, output register t + 10, first beat or record presented t + 11. The
       earlier estimate of about 10 left out the output register.
   * - data buffer at full rate
     - 12 of 16 beats
     - a one-beat order holds its beat from t to t + 11, so at one order a cycle 12 beats are
       held
   * - orders with responses
     - 0.70 ceiling, target 0.65
     - responses every 4 cycles, a fifth Order Replaced: (0.8 x 1 + 0.2 x 2) / 4 = 0.30
       slots a cycle
   * - decision loop
     - 2.4 of 2.353 ns
     - the release of an Order Accepted: 0.1 clock to output, 0.2 forward select, 0.3 3:2
       compressor, 1.4 64-bit add, 0.3 selects, 0.1 setup (GR27). Other releases are 2.1 ns,
       the room and credit compares 2.0 ns.
   * - response wait
     - under 55 cycles
     - W <= 16 + 6W / 32 + W / 2 with at most one command every 32 cycles, plus the event being
       picked and the rounding of the rates, so the response queue holds at most 15 of its 32
       frames
   * - stamp width
     - 10 bits
     - with 16 replays of 7 cycles ahead and one resent command's pause of 5,
       W <= 133 + 0.6875 W gives W < 426, under the 512 that modulo-1024 compares allow
   * - room width
     - 40 bits
     - limits are 32 bits and a passed order never takes a room below 0, so rooms need little
       more than 33 bits. The rest covers loads and position writes, and the wrap modulo 2^40
       is stated, so the reference model matches in any case.
