Protocol models
===============

Two Murphi models check the host-port protocol and the tracker pipeline with
rumur. The message model (``dv/model/bnt_msg.m``) treats every unit step as
atomic and every host-port channel as an ordered queue. The pipeline model
(``dv/model/bnt_pipe.m``) steps the tracker table, the CAM, the snoop
pipeline, commit selection and the commit queue one clock cycle per rule.
Both run at the smallest size at which requests collide and check the same
properties:

- A line has at most one owner, and the bridge has at most one request or
  owned line per line address.
- The bridge never returns ownership or data for a line it does not hold, and
  INV_DATA carries the granted data.
- Bytes merged from old data equal the line's current value when the home
  writes them (a line is two halves with 2-bit values, so a stale merge shows),
  and a merged line still holds the old data of its grant when the commit
  queue reads it.
- A starved line is written with its byte enables unless its strobes are all
  set, so it is never merged. In the message model a starved line also holds
  no old data, and a second loss never falls during an upgrade.
- A strict line reaches the home only after every earlier line of its chain.
- Every bridge write can still post from every reachable state (rumur
  ``liveness``, which is checked as "a state where it holds is reachable"),
  a deadlock check (``--deadlock-detection stuck``), and a bounded-progress
  assertion that a tracker loses ownership at most twice. It is made at every
  loss, whatever request the lost grant answered, so it also shows that the
  grant of a starved request is never lost.

A message that the receiving state does not expect is an assertion failure.

The bridge reset of the message model is enabled from every state until it
happens, and it drops every write, so a reachable state in which every write
is done always exists and no state is stuck. The message model is therefore
run twice: with the reset step, for the safety checks, and with the reset
step removed (``RESET_STEP`` false), for the liveness and deadlock checks as
well. In the run with the reset the liveness property is written as true.

Running
-------

``make model`` (``make -C dv/model``) generates C with rumur, compiles it
with ``gcc -O2 -mcx16`` into ``build/model`` (``BUILD`` overrides the build
folder), runs the verifiers and fails when one reports an error or a
deadlock, or runs past five minutes (``TIME_LIMIT``). The bridge's verifiers
are ``bnt_msg``, ``bnt_msg_noreset``, which is generated from ``bnt_msg.m``,
and ``bnt_pipe``. The feed handler's and the risk gate's models run in the
same target and are described in their own model documents. ``THREADS`` sets
the verifiers' thread count, and its default of 0 takes every hardware thread
of the machine that generates the C. The target prints the state count and
run time of each model. The models are not part of CI.

.. table:: Results of make -C dv/model THREADS=3 (rumur 2025.02.02, shared
           machine at a load average of 9 to 18)

   ===============  ==========  ======  ======
   model            states      time    result
   ===============  ==========  ======  ======
   bnt_msg          7,634,415   78 s    pass
   bnt_msg_noreset  7,619,178   199 s   pass
   bnt_pipe         458,998     220 s   pass
   ===============  ==========  ======  ======

The bnt_msg rows are from a run of those two models alone (``MODELS="bnt_msg
bnt_msg_noreset"``) after need_d and be_only were moved to the data write.
bnt_pipe and the feed handler's and the risk gate's four models passed in the
run of the whole target before that change, which bnt_pipe does not model.
Most of the time of bnt_msg_noreset and bnt_pipe goes into the liveness pass,
which is single-threaded. On a busier machine bnt_msg_noreset can run past
the limit, and the target is then run with more threads or on a quieter
machine.

Message model
-------------

The bridge has two trackers. Start states choose whether they share a line
and whether they share a chain, and the kind of each line: covered with a
full mask, covered with strobe holes (upgrade, DR5), or not covered (OWN_D).
The older tracker is allocated first and the younger at any later step,
linked behind the older one when their line is the same. The segment data is
written at any step. Tracker 0 writes value 1 and tracker 1 writes value 2 into
the lower half, and into the upper half too when its mask is full. The agent
writes 3.

The home keeps a directory (none, bridge or agent) and memory per line. It
handles a message when it accepts it, which keeps a line's messages in
acceptance order across the request, write-data and snoop-response channels.
The one exception is SR1. A request accepted while a snoop of the bridge is
open on its line is parked and handled after the snoop's answer. A GRANT goes
on the response channel and a GRANT_D with memory's value on the read-data
channel. The caching agent is folded into the home. It requests ownership or a
read-once at any time when no transaction is open on the line, writes either
half while it owns the line, and evicts. When the bridge owns the line the home
presents a snoop and finishes the agent's transaction on INV, INV_DATA, MISS
after the bridge's write, or the write that completes a WB_PEND (before or
after the WB_PEND). A snoop of the agent is atomic.

The bridge issues OWN for a covered line as soon as it is allocated and its
predecessor has released (SR5 and DR1), OWN_D otherwise, and the upgrade OWN_D of DR5.
Only a line that has never lost ownership upgrades. A covered line whose
data is written with strobe holes after a loss is marked be_only as the data
is written, and is written as WB with its byte enables. An old-data slot can be
missing at any issue. A tracker that is not its chain's head then waits, and
a head falls back to OWN (or gives up the upgrade) and is written with byte
enables. After a loss it re-requests once the home has accepted its snoop
response. After two losses it follows DR4. A snoop is answered from the
tracker table, and the commit and post steps follow the architecture. A line
that needs old data is ready once it holds the GRANT_D data, and the commit
queue merges it as it reads the line.

A bridge reset can happen once, at any step. The bridge's queues and trackers
are cleared, the home drops its messages to the bridge and parked requests,
clears the bridge from the directory, closes open snoops as if ownership came
back without data, and stops waiting for WB_PEND writes. Writes that the home
already accepted stay in memory.

Decisions made for the message model:

- Each channel is an ordered queue of depth 2, and the six channels are
  independent of each other.
- The bridge takes a snoop only when no GRANT or GRANT_D of that line is still
  in the response or read-data channel. This is the home's grant-before-snoop
  rule with the bridge's response and read-data ready held high.
- An OWN from the bridge while the directory names the bridge is an error.
  An OWN_D then is the upgrade and is answered with memory's value.
- A snoop that finds the tracker pending or idle, or finds no tracker,
  answers MISS. The home accepts a MISS only when it has accepted the
  bridge's write during the snoop or the directory does not name the bridge.
- A loss while the upgrade OWN_D is outstanding leaves the tracker pending,
  and the GRANT_D that follows is accepted in that state. That loss is always
  the tracker's first, because a line with a loss does not upgrade. The
  progress assertion therefore covers every grant, and a separate assertion
  names a second loss during an upgrade.
- need_d and be_only are decided in the step that writes the data, from the
  tracker's losses in that step. A covered line with strobe holes takes need_d
  with no loss and be_only with one, so a line with a loss requests OWN and
  never sends an OWN_D of its own.
- A tracker is released when its write is accepted (unlink and pin are not
  modelled), which also ends its successor's wait.
- The commit queue entry takes its merged bit at the commit. The old data is
  read from the tracker when the home accepts the write, which is the latest
  point at which the queue may read the old-data slot, so a change to a
  committed line's old data before its write is seen.

Not covered: relaxed lines, reads (RD_ONCE, pins, reads served from the
buffer), poison, WR_STASH (a full line goes as a full WB), more than two
trackers or lines, allocation after a bridge reset, progress across a reset,
a shared state in the agent, and the home's bound on accepting snoop
responses and writes (the liveness check needs no fairness because it asks
only for reachability).

Pipeline model
--------------

The pipeline model has three trackers, two chains and two lines, and three
segments allocated in order. Segment 0 is on line 0 and chain 0 and is not
covered by address (OWN_D, merged by the commit queue). Start states place
segment 1 on either line and segment 2 on line 1, each on either chain, both
as full lines. Every rule is one clock
cycle. The environment chooses in each cycle whether a segment is allocated,
whether the oldest unwritten segment completes its data, which waiting request
the home grants, which owned line it snoops (also the line granted in the same
cycle), and whether the home accepts the request, the snoop response and the
write data. The home parks requests while a snoop of the line is open (SR1).
When the home finishes a snoop the agent changes the line's upper half and
gives the line back.

Cycle timing modelled, with every event visible in the next cycle:

.. table:: Pipeline steps

   ===================  =====================================================
   step                 behaviour
   ===================  =====================================================
   allocation, cycle t  CAM stage 1 compares the line against active tail
                        trackers, with the allocation now in stage 2
                        forwarded ahead of the older tail. The new tracker is
                        active and tail from t+1, with its wait flag set.
   CAM stage 2, t+1     The link is made only when the candidate is still
                        active, tail, on the line, not posted and not
                        releasing in this cycle. Otherwise the wait flag is
                        cleared.
   snoop handshake t    Match vector from the tracker table of cycle t, so a
                        grant taken in cycle t is visible to the decision.
   decision t+1         Live state of the matched tracker that does not wait,
                        commit block of every matched tracker, loss applied
                        at the end of the cycle. The starved commit of the
                        cycle answers WB_PEND.
   response             Register loaded at t+2, valid on the channel from
                        t+3. Snoop ready is a credit of 2 covering the
                        pipeline and the response queue.
   commit, cycle t      One per cycle, in this order: the starved request
                        granted in cycle t-1 (DR4), which a commit block
                        does not stop, the cut-through of a ready head on
                        its last beat with an empty commit queue, then the
                        first chain whose registered head-ready flag is
                        set, which commits only with live cready and no
                        commit block (SR2).
   cready vector        Registered from cycle t state.
   head-ready           Registered from the registered cready vector for
                        the head that follows this cycle's commit, cleared
                        for a line that is committed, not held or blocked
                        in cycle t.
   commit queue         Depth 2, one entry reserved per chain for a starved
                        request from issue to commit. The entry's merged bit
                        is taken at the commit. The old-data slot is read
                        at the post.
   release              One tracker a cycle, in the cycle after its post.
   ===================  =====================================================

Decisions made for the pipeline model:

- A new tracker holds its wait flag from allocation until CAM stage 2 has
  decided its link, because it could otherwise request in the cycle before
  the link is known.
- The head-ready flag is computed from the registered cready vector and is
  cleared for a line committed, not held or blocked in the cycle it is
  formed. The live cready check of SR2 is what stops a commit under a block
  in the pick cycle.
- Commit priority is fixed by chain index. The first chain whose flag is set
  is picked, and a pick that fails the live check leaves the cycle without a
  commit. The relaxed arbiter is not modelled.
- A committed tracker takes no event, so the model fills the commit queue
  entry at the commit rather than in the next cycle, and reads the old data at
  the post rather than at least four cycles after the commit. A snoop can
  fall anywhere between the commit and the post.
- The GRANT_D data is held from the cycle after the grant, and the cycle the
  inbound write takes to reach the old-data slot is not modelled. A merged
  line commits three cycles after its grant at the earliest.

Not covered: the upgrade (DR5) and strobe holes, old-data slot shortage and
the byte-enable fallback of a non-starved line, relaxed lines, reset, reads,
pins, poison, buffer port arbitration and aging (SR3), the two buffer reads of
a merged line and the hold register between them, and tracker reuse (three
segments on three trackers), so the identity check is exercised only against
a release in the linking cycle. Segment 2 is never on line 0, so three
segments of one line and a line 0 segment behind a line 1 segment are left
out. With segment 2 on either line the model had 840,834 states, and its
liveness pass ran past the five-minute limit.

Because the pipeline model has no upgrade, the rule that only a line with no
loss upgrades is checked only at the atomic steps of the message model. An
upgrade presented in a snoop's decision cycle, and a data write in the cycle
of a loss, are checked by neither model.

Findings
--------

Neither model found an ownership, data, order or progress violation under
the rules of the architecture, with the fixes of the design review, the
merge on the commit queue's read and the rule that only a line that has never
lost ownership upgrades. Each of the rules below was removed in turn
from a copy of a model, and the counterexample it gave is kept as a case in
``dv/tests/cases``. The directed test of a case is the harness test of the same name with the prefix ``t_``,
except for model_starved_not_merged, which t_merge_starved_upgrade runs, and
model_snoop_before_old_read, which t_model_loss_then_commit runs. The harness
has no test for model_third_loss.

.. table:: Rules shown to be needed

   ==========================================  ======  ==============================
   rule removed                                model   case
   ==========================================  ======  ==============================
   SR1, parking a request during a snoop       msg     model_upgrade_snoop
   grant applied before a same-cycle snoop     msg     model_grant_snoop_same_cycle
   loss clears old_here                        both    model_merge_cleared_by_loss
   starved grant commits in its grant cycle    msg     model_starved_commit
   WB_PEND in a starved line's commit cycle    pipe    model_starved_commit
   starved line not merged (earlier rule)      msg     model_starved_not_merged
   upgrade only with no loss                   msg     model_third_loss
   commit block in the snoop decision cycle    pipe    model_snoop_blocks_commit
   live cready at commit (SR2)                 pipe    model_loss_then_commit
   forwarding of the allocation in stage 2     pipe    model_same_line_back_to_back
   wait flag held until CAM stage 2 decides    pipe    model_same_line_back_to_back
   committed merged line answers WB_PEND       pipe    model_snoop_before_old_read
   ==========================================  ======  ==============================

The case model_merge_cleared_by_loss covers the rule that a loss clears
old_here. In the message model the failure is a head that loses, falls back
to OWN for want of an old-data slot and is granted with GRANT while it still
holds the old data of the lost grant. In the pipeline model every re-request
is OWN_D or a starved OWN, so only the invariant on held old data fails.

Under the earlier upgrade rule a covered line with one loss could upgrade. In
the message model, with the progress assertion made at every loss, such a
line was starved by a snoop during its upgrade, took the GRANT_D of the
upgrade on the ordinary commit path, and answered the next snoop with
INV_DATA, a third loss (19 steps, case model_third_loss). With that rule put
back into the current model, the assertion on a second loss during an upgrade
fails first (729,950 states, 14 steps).

A starved line now holds no old data in either model, because the second loss
clears it and the starved request is OWN. The message model checks this as an
invariant, and in the pipeline model it was found by reading the model. With the starved term removed from the merged bit, the message
model found no failure (7,367,777 states), so the term is kept in the
models only to follow the architecture. The case model_starved_not_merged was
found under the earlier rule. Under the present one its line is marked
be_only as its data is written after the loss, and sends no upgrade.

In the pipeline model the starved line commits in the cycle after its grant.
A snoop handshaken in the grant's cycle decides in that commit cycle, and
with the WB_PEND answer removed it answered INV and took the line away from
the starved request, a third loss.

A committed line that answered a snoop with INV_DATA lost old_here before the
commit queue read the old-data slot. The snoop was handshaken in the cycle
the merged line committed, and its decision fell before the queue's read.

With SR1 in place, removing the rule that a tracker re-requests only after its
snoop response has been accepted gave no failure in either model (the
message model with 11,013,575 states, and 10,998,338 without its reset step,
the pipeline model with 672,057), because the home parks the early request
until the answer is handled. The rule stays, so the bridge never depends on the home's
parking.
