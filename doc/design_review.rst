=============
Design review
=============

The architecture was checked against the requirements by working concrete cases through it
(operations that meet on the same state, full queues, errors and resets in mid-operation)
and by recomputing its budgets. Every row below is a fault that was shown with a failing
case, and its fix is part of the design. Rows DR1 to DR11 come from the check of the first
architecture, rows SR1 to SR6 from a second check of the revised architecture, and rows MR1
to MR11 from a check of the change that merges a partial line with its old data as the
commit queue reads it, in place of a merge copy in the buffer. Row RT1 comes from a later
reading of the read turns against the request fairness rule. Rows RC1 and RC2 come from a
check of the change that starts commit selection at registers, with the starved line
committing in the cycle after its grant. Rows LR1 to LR6 are faults found in the released
design by directed cases (LR6 is met more often under LR5's pacing), and rows PR1 to PR4
come from a check of the change that mends LR1 to LR4. Where a later fix replaced an earlier
one, the row gives the fix in force.

The covering tests are top-level tests of the harness. The protocol models are run by
``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 33 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR1
     - Three short writes land in one line. The third links to the first tracker, so two
       successors request the line when it is released. Bursts that share a line and are
       allocated in consecutive cycles miss each other in the two-stage CAM, and a
       predecessor released during the lookup is waited on forever. The result is two OWN_D
       for one line, stale bytes written over newer ones, or a hang.
     - critical
     - A tail flag per line, with a new tracker linked to the tail only. The CAM forwards
       allocations still in its stages. The predecessor's identity is checked when the link
       is made. An assertion allows at most one tracker per line requesting or owning.
     - t_dr1 and the tracker unit testbench (pass, make test). make model (passes)
   * - DR2
     - A snoop looks a line up and the line commits before the snoop decides, yet the snoop
       answers INV, so the agent takes the line and the queued WB overwrites it. A snoop
       taken in the grant's cycle that reads the state before the grant answers MISS while
       the bridge goes on to own the line.
     - critical
     - The decision stage reads live tracker state with a same-cycle grant applied first. A
       snoop hit blocks that tracker's commit in the decision cycle.
     - t_dr2 (passes, make test). make model (passes)
   * - DR3
     - The home accepts an INV after the bridge's re-request for the same line, grants the
       line while its directory still names the bridge, and then gives it to the agent, so
       the line has two owners. A WB accepted before its WB_PEND leaves the home waiting for
       a write that already came.
     - critical
     - A tracker re-requests only after its snoop response is handshaken. The home orders a
       line's messages across the request, write-data and snoop-response channels, and a
       WB_PEND is completed by the write in either order. A line posted before the snoop
       decides answers MISS.
     - t_dr3 (passes, make test). make model (passes)
   * - DR4
     - A partial line loses ownership after its merge, an agent writes other bytes, and the
       line commits its stale merged bytes over them after the next grant. Under a hammering
       agent a starved OWN_D line loses again before every merge, and a starved OWN line
       loses to other commits or a full commit queue.
     - critical
     - A loss clears old_here, so a line is merged only with the GRANT_D data of its current
       grant. A starved line requests OWN and is written as WB with byte enables unless its
       mask is full. It has a reserved commit-queue entry and commits in the cycle after its
       grant, which no snoop can block, so a snoop handshaken in the grant's cycle or the
       next answers WB_PEND.
     - t_dr4 (passes, make test). make model (passes)
   * - DR5
     - A 100-byte packet at 0x1000 in two full-width beats. The second line is covered by
       address, takes OWN and then has strobe holes, so every packet tail is written as a
       partial WB, unmerged and never stashed.
     - major
     - A covered line requests OWN at once. If its strobes leave holes, it sends OWN_D while
       it holds the line (an upgrade), and it is merged and can be stashed. This replaces
       the first fix, in which the last line waited for its strobes (see SR5).
     - t_dr5 (passes, make test)
   * - DR6
     - ID 3 writes a line with strobe holes, which commits and waits in the commit queue. A
       read on ID 3 to the line sends RD_ONCE, the home serves it before the WB, and the read
       returns stale bytes.
     - major
     - A read line whose tracker is committed and unposted but not whole waits until it
       posts. The home snoops the bridge for an RD_ONCE to a line the bridge holds.
     - t_dr6 (passes, make test)
   * - DR7
     - GRANT_D brings poisoned data, the merge copies it, and the line is written as a clean
       whole WB. INV_DATA has no poison field for poisoned old data.
     - major
     - Old-data poison carries into a merged line, which is written with poison and never
       stashed. The snoop response and the write data carry poison. B is SLVERR only for
       poison on a W beat.
     - t_dr7 (passes, make test)
   * - DR8
     - A registered snoop input, two CAM stages, a rules stage and a registered response give
       a MISS in 4 cycles against 3. Misses and hits at different latencies collide on the
       one response channel.
     - major
     - One fixed 3-cycle pipeline for every answer, with the CAM compare taken straight from
       the port in the handshake cycle.
     - t_dr8 (passes, make test)
   * - DR9
     - Commit selection as a 128-way round-robin followed by the token hand-off through a
       128-to-1 mux needs 2.3 to 2.9 ns against the 2.353 ns clock. Splitting it over two
       cycles halves one chain's rate.
     - major
     - A registered head-ready flag and a prefetched next head per chain, a 16-way strict
       arbiter, and a separate pipelined arbiter for relaxed lines used when no head is
       ready.
     - t_dr9 (passes, make test). make synth meets 425 MHz before placement at full size.
   * - DR10
     - The last beat, buffer write, commit, buffer read, macro output and registered
       WR_STASH take 5 cycles against 4, and every port conflict adds one.
     - major
     - Cut-through. A ready head that finds the commit queue empty commits as its segment is
       written, in the cycle after its last beat, and sends WR_STASH from the segment while
       the buffer is written in parallel.
     - t_dr10 (passes, make test)
   * - DR11
     - With the slot index equal to the tracker index, one-line writes at offset 32 touch two
       partial lines each and use 4 slots, which leaves 64 usable trackers. 56 trackers at 93
       cycles of residency carry 0.60 lines per cycle.
     - major
     - Slots are separate from trackers. A data slot is taken at a segment's first beat, an
       old-data slot when OWN_D is sent after the line's data is written, and a read slot when
       RD_ONCE is sent. W and reads leave OLD_SLOT_RESERVE slots for old data. A head without an old-data slot requests
       OWN and is written as WB with byte enables.
     - t_dr11 (passes, make test)
   * - SR1
     - A line answers a snoop with WB_PEND, posts and is released, and its same-line
       successor sends OWN. The home accepts the OWN while the WB_PEND is still waiting on
       the snoop response channel and grants it, then gives the line to the agent, so the
       line has two owners.
     - critical
     - The home holds a request accepted while a snoop of the bridge is open on the same line
       until the snoop's answer is handled, and the answer may pass the request.
     - t_sr1 (passes, make test). make model (passes)
   * - SR2
     - Commit selection uses a registered ready flag. A loss in cycle t clears the tracker's
       ownership, but the flag still shows it ready in cycle t+1, so the line commits without
       ownership.
     - critical
     - A tracker commits in a cycle only if its live ready signal is set and no snoop blocks
       it in that cycle, except a starved line in the cycle after its grant. A loss clears the
       ready signal from the next cycle.
     - t_sr2 (passes, make test). make model (passes)
   * - SR3
     - Under continuous W traffic the buffer's write port always serves W segments and its
       read port always serves commits, so merge copies and buffer reads for R wait without
       end, and lines that need a merge and reads stall.
     - major
     - An R buffer read that has waited AGE_LIMIT cycles takes the read port ahead of commit
       reads. The merge copy is gone (MR2), so W segments yield the write port to inbound
       data, and in a run of more than 16 partial segments to the pacing that leaves every
       second cycle for their old data (LR5).
     - t_sr3 (passes, make test)
   * - SR4
     - With one starved request allowed in the whole bridge, an agent polling descriptors of
       several streams starves lines in several chains, and they request one at a time, so
       the polled traffic runs at one home latency per line.
     - major
     - One starved request per chain may be in flight, each with its own reserved
       commit-queue entry.
     - t_sr4 (passes, make test)
   * - SR5
     - Under the first DR5 fix the last line of every burst requests ownership only after its
       last beat, so it cannot hold ownership when that beat arrives and never cuts through.
       The stash bound of 4 cycles is missed for every packet tail.
     - major
     - Every covered line requests OWN at once. A covered line with strobe holes upgrades
       with OWN_D, which the home answers from memory without snooping.
     - t_sr5 (passes, make test)
   * - SR6
     - A poisoned line at the home receives a WB with byte enables and poison clear, and the
       home clears the line's poison although most of its bytes are still the poisoned ones.
     - critical
     - The home keeps the stored poison on a WB without all 64 byte enables and with poison
       clear. Only a write of all 64 bytes with poison clear clears it.
     - t_sr6 (passes, make test)
   * - MR1
     - A line with strobe holes is now merged only as the commit queue reads it, so its data
       slot holds the device's bytes alone. A read on the same ID right after the line
       commits, with write data held off, is copied from the buffer and returns the bytes of
       the slot's holes instead of the line's old data.
     - critical
     - A committed, unposted line is copied from the buffer only when the device wrote all 64
       bytes (full). A merged or partial line makes the read wait until it posts and then
       send RD_ONCE.
     - t_merge_read_held (passes, make test)
   * - MR2
     - Three writes of the one buffer write port per merged line (W data, GRANT_D data, merge
       copy) cap merged lines at one in three cycles, and the merge waits out collisions with
       W and inbound data. One-line writes at offset 32 reach 0.256 lines per cycle against
       the test's 0.30.
     - major
     - The merge stage, the merge event and the merged field are removed. The commit queue
       reads a merged line's data slot with its mask and then its old-data slot, and picks
       each byte. A merged line costs two writes and two reads.
     - t_dr11, 0.496 lines per cycle with the pacing of LR5 (passes, make test)
   * - MR3
     - The commit queue frees an entry only every second cycle while its lines are merged, so
       a ready head and a starved request waiting for its reserved entry wait up to twice as
       long as the commit bound allowed, and the worst case of 849 cycles at L = 80 no longer
       holds.
     - major
     - The bound takes H = 2 + 2 (2 (NCHAIN - 1) + 1) = 64 and W_s = 2 CQ_DEPTH = 64, which
       gives 873 cycles at L = 80. The harness checks every write against 873 cycles plus
       the write-data delay of MR4.
     - t_corner_starve_full, t_snoop_wait, t_model_starved_commit and t_sr4 with the bound
       check (pass, make test)
   * - MR4
     - A line's write-data message was bound to CQ_DEPTH + 1 cycles after its commit, which a
       queue of merged lines, or snoop and aged R reads taking the read port, exceeds.
     - minor
     - The delay is 2 CQ_DEPTH + 1 cycles while the home accepts write data every cycle, plus
       one cycle for every snoop read and aged R read that takes the read port in that time.
     - the progress task of the ordering proof, at 2 CQ_DEPTH + 1 with the buffer granting
       every read (make formal), and the harness's bound check (make test)
   * - MR5
     - The architecture still described the merge stage, the merged field and merge event,
       merge priorities on both buffer ports, the poison formula with merged, and reads that
       copy merged lines from the buffer, so the document and the RTL disagreed.
     - minor
     - The architecture describes the commit-queue entry, the two reads and the per-byte
       merge, the buffer ports without merges and reads that copy only full lines.
     - none (document read against the RTL)
   * - MR6
     - A snoop read, which is never refused, takes the read port between a merged line's two
       reads. The first read's data leaves the buffer's output in the next cycle, so without
       a register the line is sent with the wrong bytes.
     - critical
     - The commit queue holds the first read's 512 data bits and 64 mask bits until the
       second read's data arrives. The poison comes from the queue entry. The phase flag is
       reset, and assertions check that the register is free when it loads and unchanged
       until the second read.
     - the ordering unit testbench, with random read grants and the reads checked slot by
       slot (passes, make test)
   * - MR7
     - A head becomes ready as its segment is written while a merged line sits between its
       two reads. If cut-through looked only at the queue FIFO and the output register, the
       cut-through line would reach the write-data channel first, against commit order.
     - critical
     - Cut-through needs the queue's count of committed, unposted lines to be zero. The count
       covers a line from its commit to its post, through the entry stage, both reads and the
       hold register, and an assertion checks that all of them are empty at a cut-through.
     - the ordering unit testbench, which checks posts against commit order (passes, make
       test)
   * - MR8
     - A merged line read as a line with byte enables is sent with its mask and loses the old
       bytes, and a merged line stashed without regard to opoison puts poisoned data in a
       core's L2.
     - major
     - A merged line is sent with o_hp_wd_be all ones, and as WR_STASH only when it is
       stashed and neither wpoison nor opoison is set.
     - t_dr5, t_dr7 and the ordering unit testbench (pass, make test)
   * - MR9
     - The old-data slot is now read after the commit. A GRANT_D write still in flight when
       the queue reads the slot, or a GRANT_D for a tag with no OWN_D outstanding that writes
       the slot, sends stale or foreign old bytes.
     - critical
     - GRANT_D data lands in the slot in the cycle after its handshake, the line commits no
       earlier, and the queue reads the slot at least four cycles after the commit. A GRANT_D
       is written only when its tag has an OWN_D outstanding. Top-level assertions check that
       the queue never reads a slot that inbound data writes in the same cycle and that every
       inbound write follows an accepted grant or read data.
     - t_merge_read_held, t_dr4, t_model_merge_cleared_by_loss and t_regs (pass, make test)
   * - MR10
     - A line loses once, then loses again during its upgrade, so it is starved with its OWN_D
       outstanding, and the GRANT_D brings old data. A merge decided by need_d and old_here
       alone sends it merged, against the rule that a starved line is written as WB with its
       byte enables unless its strobes are all set.
     - major
     - A line is merged only when it is not starved. Since LR2 a line with a loss no longer
       upgrades, so a starved line never holds old data, and the term is kept as a guard.
     - t_merge_starved_upgrade and the ordering unit testbench (pass, make test)
   * - MR11
     - The queue head read tracker fields through the FIFO's 32-way read and a 128-way select
       in one cycle, and the merge adds old_slot, opoison and the merged predicate to that
       path. Sampling them in the commit cycle instead puts the 128-way select behind the
       commit arbiter, which already misses 425 MHz.
     - major
     - The queue entry is filled in the cycle after the commit by the registered tag (slots,
       the merged and masked bits, poison and op). Address, core and burst are read by the
       lookup stage's registered tag at the line's last read. Each select runs from a
       register to a register, at the cost of one cycle from commit to write data.
     - make synth meets 425 MHz before placement at full size.
   * - RT1
     - Write data held at the home keeps 110 of the 128 slots with write lines, so read
       lines hold read entries but find no read slot, while hammered trackers re-request.
       The fairness rule counted those read lines as waiting, which would allow each tracker one request and
       then hold every write behind a read slot that returns only after R, which the device
       may hold until it has B. A read line that waited for a partial line to post and looked
       up again was also presented before lines already counted into a read turn, so a
       counted line missed the turn and the trackers took a second lap while it waited.
     - major
     - A read line waits only while it holds a read slot or can take one. Read lines take
       read slots in the order in which they became ready, which bnt_rd keeps in a FIFO of
       entry indices.
     - t_meet_request_fair_slots (passes, make test)
   * - RC1
     - The strict arbiter moves past a picked head even when a starved commit takes the slot.
       Chain 0's head is ready and the pointer is at 0, and chains 1 to 15 each have a starved
       head with its OWN outstanding. Chain 0 is picked and loses the slot to chain 1's
       starved commit, the pointer moves on, and chain 1's next head commits. After the k-th
       such steal k chains pass chain 0, so it waits 15 steals and 120 passes, past the 62
       cycles that H allows.
     - major
     - The pointer moves only past a pick that had the commit slot, that is when no starved
       commit, cut-through, full queue or reservation of the last entry took the cycle,
       whether the live check then passes or not. Assertions check that the pointer moves
       only then and stays otherwise.
     - the ordering unit testbench, whose steal phase meets a ready head with the starved
       commit of every other chain in turn and checks it against H, and t_rc1 with the bound
       check (pass, make test)
   * - RC2
     - The head-ready flag is formed from the registered o_cready alone. Chain c holds X, then
       a relaxed line R that holds its line and is written, then Z. R commits on the relaxed
       path in the cycle before X commits, so R becomes the head with its flag set from an
       o_cready two cycles old. Chain c is picked and R fails the live check, so the slot is
       lost with no loss of ownership to explain it.
     - minor
     - The flag is also cleared for a line that has committed, does not hold the line or is
       blocked by a snoop in the cycle it is formed, and for the relaxed arbiter's pick. A
       flag is then stale only under a snoop block in the pick cycle, which an assertion
       checks, and the live check stays.
     - t_rc2, with the assertion on every strict pick that fails its live check (passes, make
       test)
   * - LR1
     - Writes wait on R through a line pinned by a read. 128 trackers, home latency 10, the
       home holds write-data ready low for 400 cycles. T (ID 3, line X) commits and waits, U
       (ID 4, line X) waits for T's release, 111 lines of a 128-line burst on ID 4 take W data
       behind U and leave OLD_SLOT_RESERVE slots free. An AR on ID 1 waits for a read slot,
       and an AR on ID 2 of X is copied from T, which is pinned until that copy is read out
       for R, behind the read on ID 1. T posts but is never released, U never requests, and
       nothing moves. A device that takes R only after the B of its earlier writes hangs the
       same way with two writes of one line.
     - serious
     - A copy pins the line's data slot and not its tracker. Release needs only posted and
       unlinked. A data slot pinned at its release stays out of the pool until the last read
       that pinned it has been read out, so no write's request, commit, post or B waits on R.
     - t_repair_pinned_slot, t_repair_r_after_b and t_repair_r_after_all_b (pass, make test)
   * - LR2
     - A line loses ownership a third time. A covered line loses once, its W beat with
       strobe holes arrives before its second grant, and it sends an upgrade OWN_D. A snoop
       takes the line (second loss), so it is starved with the OWN_D as its re-request. That
       request has no reserved commit-queue entry and need not come from the chain's head,
       and its GRANT_D puts the line on the ordinary commit path, where a third snoop takes
       it again.
     - major
     - Only a line that has never lost ownership upgrades. A covered line written with holes
       after a loss is be_only from its data write, so it requests OWN and is ready at its
       grant, and every starved request is an OWN sent under the starvation rule.
     - t_repair_third_loss and its two variants, in both builds (pass, make test). make model
       (bnt_msg asserts at most two losses over every grant; the old rule fails it)
   * - LR3
     - An RD_DATA handshaken while its RD_ONCE still waits in the request output register is
       taken, and R returns its data. The RD_ONCE is then sent for a read that has finished,
       and its RD_DATA can meet a later read line in the same entry.
     - major
     - An RD_DATA is taken only for an entry whose RD_ONCE was handshaken in an earlier
       cycle. Otherwise it is dropped as a protocol error and writes nothing.
     - t_repair_early_rd_data and t_repair_same_cycle_rd_data, with the same cases for GRANT
       and GRANT_D (pass, make test)
   * - LR4
     - The reset is untimed at full size. The constraints of make synth and make synth-feed
       cut every path from i_rst_n, which also removes the paths where the reset is logic
       (o_wready, o_bvalid, o_rvalid and four internal valids) from timing, and only the
       units' layouts at NTRK=16 time the reset.
     - major
     - The reset's net is ideal before placement, and i_rst_n has a maximum input delay of
       the port delay plus 650 ps for the buffer tree at full size, so every path from it is
       timed. The internal valids no longer take the reset. Both synthesis targets report
       the worst reset path and fail when none is timed.
     - make synth and make synth-feed (reset paths met)
   * - LR5
     - t_dr11 reached 0.443 partial lines a cycle against 90% of the two-write bound, 0.45.
       W writes partial segments one a cycle, their GRANT_D data returns about 83 cycles
       later as a run that holds W off, and their lines wait for the commit queue's two
       reads with two slots each until W stalls on the slot reserve.
     - minor
     - A partial W segment waits while the pace count is above 16. Each partial segment
       adds two and every cycle takes one off, so a long run of partial segments alternates
       with its old data.
     - t_dr11, 0.496 lines per cycle (passes, make test)
   * - LR6
     - Home latency 70 for OWN and OWN_D and 30 for RD_ONCE, W held back. 25 one-beat
       partial segments on IDs 2 to 13, then a full stashed line X on ID 1 whose grant comes
       before W is let go, and an 8-line read. The last partial segment waits for its pace
       in the W output register when X's last beat is taken, X's segment goes to the
       staging register and then waits for two RD_DATA writes, and its WR_STASH is
       presented 5 cycles after its last beat. An RD_DATA handshaken in the cycle before
       the last beat holds the earlier segment and delays X the same way.
     - major
     - The W path takes a segment's last beat only in a cycle in which its output register
       is empty or written, so every segment is offered to the buffer in the cycle after
       its last beat. The staging register only gathers the beats before the last.
     - t_repair_cut_paced and t_repair_cut_blocked (pass, make test)
   * - PR1
     - An upgrade loaded into the request output register in the decision cycle of the
       snoop that takes the line would be presented after the loss, as a second request of
       the tag or ahead of the INV response, and the rules gave no order between the issue
       and the loss in one cycle.
     - serious
     - A loss cancels an issue of the same tracker in its cycle, which an assertion checks.
       Only an upgrade presented no later than the decision cycle is the re-request, and the
       request rule states that exception.
     - t_model_upgrade_snoop, and the request unit's assertion in every harness run (pass,
       make test)
   * - PR2
     - Pins, unpins and releases meet on one slot. A read's last unpin meets a new read's
       pin of the same slot, so the slot would return to the pool while the new read still
       copies it. An unpin meets the release of its slot, so a release that keeps the slot
       for a pin would wait for an unpin that has already passed.
     - major
     - A pin in the cycle of an unpin of the same slot counts as a later holder, so no
       unpin is sent. An unpin in the release's cycle returns the slot at the release.
       Assertions check that pinned slots are exactly those held by read entries, that no
       pinned slot is free, offered or written, and that a pin never meets its slot's
       release.
     - t_reads_pinned, t_release_read_orders and t_meet_pinned_snoop, which hit the cover
       points of a kept slot and its return (pass, make test)
   * - PR3
     - A line with a loss marked be_only only once it holds the line is marked a cycle or
       more after its grant, through the request arbiter, so it commits later than the 3
       cycles after its grant that the commit bound assumes.
     - minor
     - be_only is set at the data write of a covered line with holes and a loss, before its
       grant.
     - t_repair_third_loss, which checks the line against the commit bound (passes, make
       test)
   * - PR4
     - The request rules said both that a line with a loss is written with byte enables and
       that a covered line whose data has holes when it requests sends OWN_D, which then
       merges.
     - minor
     - A covered line with holes sends OWN_D only if it has never lost ownership. Written
       with holes after a loss, it requests OWN and is written with byte enables.
     - t_merge_starved_upgrade (passes, make test)
