Risk gate protocol models
=========================

Two Murphi models check the order lifecycle and the event pipeline of bnt_gate with rumur.
The lifecycle model (``dv/model/bnt_gate_life.m``) takes one session and one symbol, the
host, the gate and the exchange, and makes every decision of the gate one atomic step. The
pipeline model (``dv/model/bnt_gate_pipe.m``) steps the decision pipeline one clock cycle per
rule, with its tables, the stamp merge of the three queues, the forwarding, the speculation at
R3 and the replay. The rules are those of the Benitoite risk gate interface, sections Checks
and Exposure accounting, and the pipeline is that of the Benitoite risk gate architecture,
sections Merge, Pipeline, Forwarding, Speculation and Replay.

Running
-------

``make model`` (``make -C dv/model``) builds and runs both models after those of the other
two blocks, with the flags and the five-minute limit of the bridge's protocol models
document. A model fails when it reports an error, a deadlock or a liveness violation, or runs
past five minutes.

.. table:: Results of make -C dv/model for the two gate models (rumur 2025.02.02, shared
           8-core machine)

   ===============  ==========  ======  ======
   model            states      time    result
   ===============  ==========  ======  ======
   bnt_gate_life    2,572,073   15 s    pass
   bnt_gate_pipe    80,198      2 s     pass
   ===============  ==========  ======  ======

Lifecycle model
---------------

The host numbers its orders 1 to 3 in turn, and an order's slot is its UserRefNum modulo 2,
so orders 1 and 3 share a slot. Each order is an Enter or a Replace of any order the host
chooses, with a quantity from 0 to 3 and a price of 1 or 2, and the host sends Cancel Orders
with any quantity left. The gate decides each message as it is sent, with the checks REFNUM,
SLOT, UNKNOWN, QTY, POSITION and CREDIT, and the symbol has a maximum long of 3, a maximum
short of 2 and the session a credit limit of 5. Two messages can be in flight each way, in
order.

The exchange takes the host's messages in order. It accepts an Enter with any quantity from
1 to the order's, or rejects it. It replaces a live original with a new order open at any
quantity up to the Replace's, or refuses the Replace, which it always does for an original
that is no longer live. It reduces a live order for a Cancel Order and answers with Order
Canceled, and it drops a Cancel Order for an order that is not live. At any time it fills or
cancels any part of a live order. Once every order has ended and nothing is in flight, a new
trading day starts with the same limits.

The model checks:

- The rooms equal the limits less the position and the quantities that the order table
  reserves, and the credit room equals the credit limit less the reserved notional and the
  executed notional.
- The reserved long exposure, short exposure and notional cover what the exchange can still
  reach: its position and executions, and every order live at the exchange or on its way
  there, each counted as filled. The exchange's exposure so counted stays within the limits.
- No passed order takes a room or the credit room below zero.
- Once every order has ended, every slot is free, the rooms and the credit room are back to
  the limits less the position and the executions, and the gate's position and executions
  equal the exchange's.
- Every response finds an order in the table in the state that expects it. A response for
  no order, an Accepted of an order that is not pending, an Order Replaced of an original
  that is not being replaced, or a quantity above the open quantity is an ``error``. The
  interface matches a response by its slot and UserRefNum alone and asks for no state, so
  these checks are stricter than the design. They hold because the exchange answers in
  order, for example an Accepted always before an Order Replaced of the same original.
- No state is stuck (``--deadlock-detection stuck``).

The model needed these rules, which the interface states: a Replace may name an original
that is still pending; a passed Replace sets the session's last UserRefNum; a Rejected of a
replacement clears its original's being-replaced mark only while the original's slot still
holds that order; a Cancel Order changes no state in the gate; and a session's responses are
taken in the order the exchange sent them. With the original's reservation released when a
Replace passed, the long-exposure check failed on the first Replace (case
``gate_model_replace_reserve``).

Left out of the lifecycle model: stale or skipped UserRefNums (the host numbers its orders in
turn), a fourth UserRefNum (so a reused slot whose order is itself being replaced when a late
Rejected arrives is not reached), writes of limits, positions or credit, kill and enable, reset and loaded orders, malformed and unmatched
responses, and more than one symbol or session.

Pipeline model
--------------

The model has two symbols and four slots, and UserRefNums 1 to 4, each in its own slot. Its
state holds the tables as written by every decision so far (order entries, valid, open,
replacing and replaced-by bits, symbol state and maximum long), the last four decisions'
writes, the event in each of the stages R1 to D with what it read at R1 and R3 and its guess
at R3, the three queues with the age of each event's stamp, the replay buffer and the merge's
pause. In each cycle the decision at D takes the order entry of its slot from the newest of
the last four decisions that wrote it, else from its read at R1, and the symbol state of its
index from the newest of the last two, else from its read at R3. Reads at R1 and R3 see the
write of their own cycle.

Each run is one of seven meeting cases, from one of nine start tables in which orders 1 and 2
are open on symbol 0 or 1 or absent (last UserRefNum 2). The case's events are pushed in
order, each in any cycle from that of the event before it, so the model covers every spacing,
and every pair pushed in one cycle by two sources.

.. table:: Meeting cases of the pipeline model

   ====  ===============================================================================
   case  events
   ====  ===============================================================================
   0     Enter 3, Replace 3 to 4 right behind it, Accepted 3, Order Replaced (3 to 4)
   1     a stale Enter repeating UserRefNum 1 on either symbol, Executed 1, Enter 3
   2     Replace 1 to 3, Order Replaced (1 to 3), Enter 4 on either symbol
   3     a limit write on either symbol, Enter 3 and Enter 4 on symbol 0
   4     a position write on either symbol, Enter 3 on symbol 0, Executed 3
   5     Enter 3, then Rejected 3 or Canceled 3 while Enter 3 is in the pipeline, Enter 4
   6     Replace of order 1 or 2 to 3, Rejected 3, Replace of the same original to 4
   ====  ===============================================================================

The model checks:

- The order entry and the symbol state that D uses equal the tables after every earlier
  decision.
- A Replace or response whose guess at R3 differs from the order it matches is replayed, and
  no event is replayed twice.
- Events are decided in the order in which they were picked, replays included.
- Every run ends with every event decided (rumur ``liveness``), and no state is stuck.

With a window of three decisions for the order entry, or one for the symbol state, the model
fails (cases ``gate_model_entry_window`` and ``gate_model_state_window``), so both windows
are as small as they can be. Without a creator in R4 to D as the first source of the guess
the model still passes, because the replay covers every wrong guess. That source keeps a
Replace right behind its original's Enter from being replayed.

The model found one fault in the replay as first written: only the events in R1 to D were
dropped, so the event that the merge picked in the replay's own cycle entered R1 ahead of the
replayed events and was decided before events with earlier stamps (case
``gate_model_replay_pick``). The event picked in that cycle now goes back with the others,
and the replay buffer holds seven events.

The model's guess at R3 takes a creator in R4 to D whatever its UserRefNum, while the
architecture passes over a creator whose UserRefNum is not above the session's last one. The
model therefore guesses wrong and replays in cases that the design does not replay (such as
case 1), and each of its replays is checked all the same. The architecture lets an event that
was dropped behind a replay replay once more on its own second pass; no modelled case reaches
that, and the model's check that no event replays twice held in every run.

Left out of the pipeline model: REFNUM_WRITE and other commands than the limit and position
writes, prices, notional and the credit room (every price is 1, and
the session registers are read directly at D, not forwarded), the symbol keys and key writes
(an Enter names its symbol index), rate ticks, kill and session enable, sells in an Enter,
quantities above 1, runs of more than four events, and queues deeper than one event (two for
responses).
