Feed handler protocol models
============================

Two Murphi models check the gap recovery and line arbitration of bnt_feed with rumur.
The protocol model (``dv/model/bnt_feed_chan.m``) takes one channel, its two lines and
the retransmission server, and makes every decision of the sequencer one atomic step. The
pipeline model (``dv/model/bnt_feed_pipe.m``) steps the sequencer one clock cycle per
rule at two channels, with the channel table, the hold store and its lists, the pending
and expiry flags, the two-stage event pipeline and its bypass. The decision rules are those
of the Benitoite feed handler interface, sections Decisions and Gap rules, and the pipeline
is that of the Benitoite feed handler architecture, section Sequencer.

Both models check:

- The data and gap records of a channel tile its sequence space from the E at which it
  was armed. The new messages of a data record (S + skip to N - 1) and the messages of a
  gap record start where the previous record ended, and no record is empty. The end
  record comes only when every message up to the session's end is covered.
- Every gap decision (request, repeat, report) has G > E, and a gap record never covers
  a held message. In the protocol model it also never covers a message that a line past
  E can still offer.
- The held cell count of a channel equals what its lists hold, and every held packet
  leaves its list exactly once. In the pipeline model every used hold descriptor is on
  exactly one list, no list reaches a free descriptor, no decision reads a freed
  descriptor, no descriptor is freed twice, and a push links only from the list's tail.
- With no re-examination pending, every held head starts above E, a running channel
  with a line past E is in WAIT or RECOVER, and WAIT has exactly one line past E.
- A channel whose E reaches a stored session end is in ENDED, and an ended channel
  holds nothing once its re-examination has ended.
- Progress: from every reachable state a state is reachable in which every channel has
  ended with nothing held (rumur ``liveness``), and no state is stuck
  (``--deadlock-detection stuck``). The protocol model also allows at most the skew window and
  RETX_RETRIES + 1 timeouts (three expiries) at one E, so a gap that the server leaves
  open is reported within a bounded number of expiries.

An event that its state does not expect (a timer expiry without a timer, an arrival or
a covering held head in a mode that takes none) is an ``error`` statement.

Running
-------

``make model`` (``make -C dv/model``) builds and runs both models after the bridge's,
with the flags and time limit of the protocol models document. A model fails when it
reports an error, a deadlock or a liveness violation, or runs past five minutes.

.. table:: Results of make -C dv/model (rumur 2025.02.02, 8 threads, shared machine at a
           load average of about 10)

   ===============  ==========  ======  ======
   model            states      time    result
   ===============  ==========  ======  ======
   bnt_feed_chan    3,646,323   54 s    pass
   bnt_feed_pipe    1,078,613   58 s    pass
   ===============  ==========  ======  ======

The same run passed the bridge's three models. More than half of each feed model's time
is the liveness pass. At a load average of about 24 the two took 52 s and 65 s.

Protocol model
--------------

The session has four messages, so E, L and S run from 0 to 4, and its end packet has
S = 4. Start states choose one of the five ways to cut the session into packets of one or
two messages, CH_CTRL.RETX set or clear, and CH_CTRL.LEARN set or clear (CH_START 0
otherwise). Each line carries every packet of the session in order and can lose any of
them, so the lines run at any skew and lose packets on A, on B or on both. A line sends a
heartbeat with S at its next packet, and the end packet once it has carried every
packet. A heartbeat or end packet that would change nothing is not offered.

.. table:: Protocol model sizes

   ==========================  ====================================================
   item                        size
   ==========================  ====================================================
   hold store                  2 descriptors per line (OVF_HOLD beyond)
   CH_HOLD_LIMIT               2 cells, a cell standing for one message
   RETX_RETRIES                1
   RETX_MAX_COUNT              2
   waiting requests            1, a newer request replaces it
   answers in flight           1
   ==========================  ====================================================

The server takes the waiting request or loses it, and answers from the requested first
sequence number in packets of one or two messages. It can stop before the count (a
partial answer), and any answer can be lost. The skew window and the retransmission
timeout run out at any step while the channel is in WAIT or RECOVER and no
re-examination is pending. A pending re-examination is decided at any step, so every
other event can come first. The channel can be turned off at any step. A drain step then
frees one held packet, and ENABLE arms the channel again once both lists are empty.

Not covered: more than one channel, sessions other than the channel's own, the early
duplicate check of the receive pipeline, cells, banks and sub-banks (the hold limit counts
messages), record back-pressure (records are always taken), retransmissions with count 0
or 0xFFFF, timer lengths (a timer runs out at any time, so a restart of the window is not
seen), and requests waiting for i_tx_tready beyond the one that is replaced.

Pipeline model
--------------

Channel 0 carries three messages, one per packet, on both lines, with CH_CTRL.RETX clear.
Channel 1 carries two messages, one per packet, on line A only, with CH_CTRL.RETX set.
Both channels start in RUN with E = 0. Each line has a hold store of two descriptors
shared by the channels, with a next pointer per descriptor and head and tail pointers per
channel and line. CH_HOLD_LIMIT is 2 cells and RETX_RETRIES is 1. Every rule that
changes the sequencer is one clock cycle. Line losses and a timer that runs out (which
sets the channel's expiry flag in WAIT or RECOVER) are steps between cycles.

.. table:: Pipeline model cycle

   ====================  ==========================================================
   step                  behaviour
   ====================  ==========================================================
   pick, cycle t         One event or none. Sources: a line's next data packet of
                         a channel, a heartbeat or end packet, a retransmission of
                         channel 1 in RECOVER starting at E (one or two messages),
                         a re-examination of a channel whose pending flag is set,
                         an expiry of a channel whose expiry flag is set and
                         pending flag clear. The flags are the registered ones.
   reads, cycle t        Channel state and the heads of the channel's two lists,
                         before the write of the event decided in cycle t.
   decide, cycle t+1     On the state and heads that the event decided in cycle t
                         wrote, when that event was of the same channel (the
                         bypass): the whole channel state, the list pointers, the
                         successor after a pop and the packet pushed onto an empty
                         list. The expiry flag is read in this cycle.
   write, cycle t+1      Channel state, lists and descriptors, records, frees.
   ====================  ==========================================================

Picking any ready source, or none, in every cycle covers every round-robin order among
the four sources and every stall by a full record queue, which is the only stall of the
sequencer. The record queue and the free queues are therefore not modelled, and neither
is the request unit (a request only puts the channel in RECOVER).

The constants ``BYPASS_STATE``, ``BYPASS_POP``, ``BYPASS_PUSH`` and ``PENDING_RULE`` take
out the bypass of the channel state, of a popped head, of a head pushed onto an empty
list, and the pending rule. ``FR3_STIMULUS`` restricts the stimulus to that of row FR3 of
the Benitoite feed handler design review (line A loses only its first packet, line B only
its last, no heartbeat, no timer, channel 1 idle), and the liveness check is then not
made. In ``dv/model/bnt_feed_pipe.m`` every rule is in and ``FR3_STIMULUS`` is false.

Not covered: OFF, ARMED and arming (the protocol model has them), the drain, channel 0
with retransmission and channel 1 on line B, packets of two messages from a line, a
descriptor store of more than two entries, the mechanism that brings a popped head's
successor to the next event (the model gives it the true successor), and the pick
order of the round robin itself.

Decisions
---------

The models follow these points, which the interface states in its sections Channel
modes, Decisions and Gap rules, and the architecture in its section Sequencer.

- A re-examination decides one head per event. It looks at line A's head first, so
  when both heads end at or below E it frees A's head, and B's head in a later event.
  The pending flag stays set after a pop or a forward. The re-examination that finds
  every remaining head starting above E clears the flag and applies the gap rules in
  the same event, including the hold limit.
- A re-examination that is picked for a channel whose flag the previous event cleared
  does nothing. An expiry that finds the pending flag set does nothing and leaves the
  expiry flag set. An expiry that finds the flag cleared does nothing.
- Re-examinations go on in ENDED and free the held packets, which all end at or below
  the session's end.
- A retransmission that covers E is forwarded in RUN, WAIT and RECOVER. It never raises
  L_A or L_B and is never held.
- G is taken afresh at every gap decision (the first request, every repeat and the
  report) from the current heads and L of the lines past E. A line past E that holds
  nothing for the channel offers its L, and a line not past E offers nothing.
- The skew window and the retransmission timeout restart at every decision that moves
  E: a data record from a line or a retransmission, a forwarded held head, and a gap
  record. An expiry flag that is set but not yet taken is cleared by such a decision.
  A hold or a heartbeat does not restart the window.
- After an advance of E in RECOVER with a line still past E, the channel stays in
  RECOVER with the retry count at 0 and sends nothing new until the timeout, whose
  repeat then asks for the rest of the gap. It goes to RUN once no line is past E.
- An event takes at most one gap decision. After a gap record the channel goes to WAIT
  (a line still past E, the window restarted) or RUN, and if packets are held a
  re-examination is made pending, so a report leaves RECOVER. The design goes to WAIT with a
  re-examination pending in every case and takes RUN at that re-examination. The models do
  not follow this path, which was settled after they were run.
- The hold limit is checked in the gap rules before the definite gap, so held cells
  over CH_HOLD_LIMIT report the gap in RUN, WAIT and RECOVER, whether or not
  retransmission is enabled.
- A packet dropped for a full hold store (OVF_HOLD) still raises its line's L.
- Arming sets L_A and L_B to the new E. Turning a channel off clears the pending flag,
  the retry count and the stored session end.
- An end packet whose S equals E when it is decided sends the end record at once.
- A newer request replaces the one that still waits, and the request asks for
  min(G - E, RETX_MAX_COUNT) messages from E.

Findings
--------

Neither model found a tiling, hold-store or progress violation with the rules of the
interface and the decisions above. With every rule in and the stimulus of row FR3
(``FR3_STIMULUS`` true) the pipeline model passes with 337 states.

Each rule below was removed in turn, from a copy of the protocol model or through the
constants of the pipeline model, and the counterexample it gave is kept as a case in
``dv/tests/cases``. The check that stopped each run is named in its case. With eight
threads, which of several counterexamples of one length a run reports first can differ
from run to run, and where two were seen the case gives both.

.. table:: Rules shown to be needed

   =================================================  =====  ================================
   rule removed                                       model  case
   =================================================  =====  ================================
   no gap decision while a re-examination is pending  chan   feed_model_expiry_while_pending
   the same, stimulus of row FR3                      pipe   feed_model_fr3_stale_head
   the same, unrestricted stimulus                    pipe   feed_model_gap_after_report
   re-examination frees heads ending at or below E    chan   feed_model_stale_head_freed
   G from L for a line past E that holds nothing      chan   feed_model_gap_end_from_l
   G from the held head, not L                        chan   feed_model_gap_end_from_head
   arming only with both lists empty                  chan   feed_model_arm_with_held
   end record from any decision that reaches the end  chan   feed_model_end_by_any_decision
   retransmissions are never held                     chan   feed_model_retx_not_held
   bypass of the channel state (whole bypass)         pipe   feed_model_state_bypass
   bypass of a popped list head                       pipe   feed_model_popped_head
   bypass of a head pushed onto an empty list         pipe   feed_model_pushed_head
   =================================================  =====  ================================

Without the end record from any decision, the only check that failed was the invariant
that a channel at its stored end has ended. Liveness still held, because the model can
turn the channel off and arm it again, and a new end packet then ends it.

Removing the restart of the retry count at an advance of E, or the hold limit, gave no
failure in the protocol model (4,164,323 and 3,734,885 states), because neither rule
is needed for tiling or progress. The first keeps a slowly answered gap from being
reported while the server still fills it, and the second bounds the held cells.
