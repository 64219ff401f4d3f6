==============================
Benitoite-IOCB verification
==============================

bnt_iocb is checked against the Benitoite-IOCB interface document at four levels. Unit
testbenches drive single units against their own models. A C++ harness drives the whole
bridge from its ports, with a home, caching agents and a transaction-level reference model
behind it. SymbiYosys proves the ordering and snoop units at 4 trackers and 2 chains, and
two Murphi models check the host-port protocol and the tracker pipeline. ``make coverage``
measures what the unit and harness runs reach, as line and branch coverage of the RTL and as
cover points bound into the design.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Check
     - Target
     - What it checks
   * - tb_axi_split (dv/unit/axi_split)
     - make test
     - bnt_axi_in against a model of AXI4 beat addresses and lanes: splitting into segments
       for every burst type, size and alignment, the covered flag, stash resolution from
       AWUSER and the windows, chain mapping, B after every post with SLVERR for poison,
       the same-ID read wait and R beats. Three seeds.
   * - tb_trk, tb_trk_small (dv/unit/trk, trk_small)
     - make test
     - bnt_trk against a reference tracker table at 128 and 4 trackers: allocation, the
       same-line links through the CAM stages, every event's state change, the snoop and
       read lookups, and release. Three seeds each.
   * - tb_ord, tb_ord_small, tb_ord_props (dv/unit/ord, ord_small, ord_props)
     - make test
     - bnt_ord against a model of the chains: strict order, relaxed commits, starved commits
       at the grant, cut-through, one commit a cycle, post order and the write-data fields.
       ord_props also runs the proof properties of formal/ as concurrent SVA at 4 trackers
       and 2 chains.
   * - tb_snp, tb_snp_props (dv/unit/snp, snp_props)
     - make test
     - bnt_snp against the snoop rules table with directed snoops in the cycle of every
       event, the answer timing of 3 cycles, the credit, and the loss and re-request events.
       snp_props runs the proof properties as SVA.
   * - harness, always on (dv/tb)
     - make test
     - In every harness test: the reference model checks every posted line byte for byte,
       strict order per ID, poison and stash of each write-data message, B after every
       post with its BRESP, R data, RRESP and R order, and the final memory image. The home
       model checks ownership (one owner per line), the request rules, every snoop answer
       against the line's state at the home, answer timing (every answer presented 3 cycles
       after its snoop when the response channel is free, and never later than 3 cycles for
       MISS and 5 for a hit), valid and payload stability, and port state in and after
       reset. The design's own concurrent assertions run in every test.
   * - make formal
     - make formal
     - bnt_ord and bnt_snp at 4 trackers and 2 chains, by k-induction: order, single commit,
       post order, commit-queue room, the head-wait and post-wait bounds, snoop answers and
       timing, loss and re-request. The properties are listed in formal/README.rst.
   * - make model
     - make model (outside CI)
     - One owner per line, no data supplied for a line not held, INV_DATA data, merge
       values, strict order, and that every write can still post, over two trackers in the
       message model and three in the pipeline model.

Harness tests
=============

Each harness test is a line of dv/tb/tests.list and runs with every always-on check above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and its own checks
   * - t_smoke
     - A few whole lines, one partial line and an exclusive access, then reads of them all.
   * - t_desc_order (4 seeds)
     - Payload then descriptor on 16 IDs, four polling agents, snoops and resets. Agents
       that see a descriptor must see its payload.
   * - t_line_rate, t_line_rate_snoop
     - Aligned 4 to 16 line bursts on 16 IDs, without and with 5% of lines snooped, over
       20,000 lines (100,000 in ``make -C dv/tb full``). The line rate is checked against
       0.93 and 0.80 lines a cycle.
   * - t_line_rate_partial
     - Unaligned packets of 1 to 16 lines on 16 IDs, each followed by a 16-byte descriptor,
       over 3,000 lines (100,000 in ``make -C dv/tb full``). The rate is reported, with no
       target.
   * - t_stash_cut, t_dr10, t_sr5
     - Cut-through lines, stashed and not, in bursts of whole lines, narrow bursts and
       100-byte packets. A burst's beats wait until all its lines are granted, and each line's
       beats until the line before it has posted, so every whole line must meet the
       cut-through conditions at the ports and be written within 4 cycles of its last W beat.
       The conditions are those of the interface's Performance section, checked from port
       events by CutCheck (dv/tb/tb_tests.h), which t_repair_cut_paced and
       t_repair_cut_blocked use too.
   * - t_snoop_wait
     - Snoop answers while the request channel is held off for 1,000 cycles, and the commit
       bound under a hammering agent.
   * - t_partial_poison (2 seeds)
     - Unaligned, holed and poisoned lines, with poisoned old data at the home.
   * - t_reads
     - RD_ONCE, same-ID waits, buffer hits, the partial committed line, R order across IDs,
       narrow reads, and more than 16 read lines against a slow home.
   * - t_reads_pinned (2 seeds)
     - Reads on the writing ID served from committed lines whose write data is held, two
       reads of one line, lines posted while reads still hold their slots, then every
       tracker needed again.
   * - t_reads_poison
     - Poisoned RD_DATA waiting behind a slow R channel, and poisoned writes copied from the
       buffer, while other reads take read slots. Every beat of a poisoned line must end
       SLVERR.
   * - t_random (8 seeds, and one at --full size)
     - Random bursts of every type, size, alignment and length, reads, snoops, stash
       windows and backpressure on every channel.
   * - t_corner_snoop_grant
     - Snoops in the cycle of the grant of a head write. At least 12 must land there.
   * - t_corner_two_chains
     - Two IDs writing the same six lines.
   * - t_corner_4k
     - INCR bursts across 4 KiB with partial lines at both ends.
   * - t_corner_starve_full
     - A starved head while every tracker is busy, with the commit bound checked.
   * - t_corner_reset_owned
     - Reset while the bridge holds lines, then traffic from the first cycle after reset.
   * - t_reset_first_access (2 seeds)
     - Resets under traffic, with AW, W, AR, an APB access and a snoop presented in the first
       cycle after each.
   * - t_regs
     - Reset values, read-write fields, unmapped and read-only offsets, stash windows,
       counters against port events, the held high word, interrupts, CNT_CLR and reset. Byte
       strobes: a WIN_BASE_HI write with two lanes, and each field in byte 0 of CTRL,
       IRQ_ENABLE, IRQ_STATUS, PERR_STATUS and WIN_CTRL, and WIN_CTRL's core in byte 1,
       written with its own lane's strobe alone and without it.
   * - t_dr1 to t_dr11, t_sr1 to t_sr6, t_rc1, t_rc2
     - The failing cases of the design review, one test each, as listed in the Design
       review document.
   * - t_starve_snoop_next
     - A snoop in the cycle after a starved line's GRANT, the line's commit cycle, answered
       WB_PEND.
   * - t_model_* (7 tests)
     - The counterexamples of the protocol models, replayed at the ports.
   * - t_meet_read_other_id, t_meet_aw_ar_same_cycle, t_meet_snoop_posted,
       t_meet_pinned_snoop, t_meet_starved_same_line, t_meet_grant_pair
     - Rows of Where requests meet: a read on another ID while the bridge holds the line, AW
       and AR of one line in one cycle, a snoop swept across a line's write-data handshake,
       a snoop of lines held by reads, two starved trackers of one line, and GRANT with
       GRANT_D in one cycle.
   * - t_meet_request_fair
     - Trackers that re-request after every loss and reads ready at once, behind a held
       request channel. No tracker may issue twice while a read entry waits.
   * - t_merge_read_held, t_merge_starved_upgrade
     - A read on the same ID right after a merged line commits, with write data held off,
       and a covered line whose strobe holes arrive after its first loss. That line must not
       upgrade, must lose only once and must be written as WB with its byte enables.
   * - t_cover_chains
     - On each of 16 IDs at once, a clean line, a line snooped once after its grant and a
       hammered line, with W held back, so that every chain commits lines with 0, 1 and 2
       losses.
   * - t_cover_aged_read
     - The write-data channel is held while one ID streams whole lines, and reads on another
       ID hit lines still in the commit queue as the channel opens.
   * - t_cover_aged_snoop
     - A partial line's INV_DATA answer takes the buffer's read port in the cycle an R read
       reaches the age limit, so the aged read waits one more cycle at the limit. The write-data
       channel is held while the commit queue fills, and the snoop is swept over 32 offsets.
   * - t_cover_poison_beats
     - Poison on the first, a middle and the last beat of 4-beat bursts, and on a single beat.
   * - t_cover_reset_states
     - Reset while lines hold old data behind a full commit queue, and reset during an
       upgrade. No line may stay held after reset.
   * - t_cover_regs
     - Writes to read-only registers complete without PSLVERR and change nothing, and
       WIN_CTRL takes only the bytes whose strobe is set.
   * - t_cover_covered_own
     - Covered lines with strobe holes, written while the request channel is held off, ask
       OWN_D as their only request, with no upgrade.
   * - t_release_fair_entries
     - Every read entry holds its line behind a closed R channel while all 128 trackers wait
       behind a held request channel. The channel opens, an agent takes each line back at its
       grant, and R opens slowly, so read lines find an entry one at a time while the trackers
       request and re-request. No tracker may issue twice while a read line waits, and at least
       one read line must wait through 32 tracker requests, in up to four such waves.
   * - t_release_fair_slots
     - Written lines, their write data held, keep the buffer down to the old-data reserve, so
       read lines have no read slot while the trackers of 16 other lines lose ownership at every
       grant. Those trackers must request again before the first RD_ONCE. The request channel
       is then held while the write data is let go and 16 more hammered lines are written. For
       each read line the harness finds the first cycle in which the rule for the n-th ready
       line lets it take a read slot, with slots counted from the ports on the late side, and no
       tracker or read entry may issue twice from that cycle to the line's RD_ONCE. At least 8
       read lines must wait so, and the new trackers must request twice before the last
       RD_ONCE.
   * - t_release_fair_trackers
     - Three waves of 64 lines whose W is held, each taken back by an agent at its first grant,
       while reads of other lines on IDs without writes keep every read entry requesting, with R
       open and the request channel ready in 30% of cycles. A tracker waits from the cycle after
       the handshake of its INV to the first cycle its next request is shown. In that window no
       other tracker may issue more than one request and no read entry more than one RD_ONCE.
       Every tracker must request again, and at least 16 waits must hold 16 or more RD_ONCE.
   * - t_release_read_orders (2 seeds)
     - Rounds of four single-line writes, full or partial, clean or poisoned, over clean or
       poisoned home lines, with write data or requests held. Each write is read on its own ID
       once or twice and on another ID, snooped, written in other bytes by an agent and written
       again by a second ID, each at its own offset from the AW. A read on the writing ID must
       return the write's bytes, and SLVERR exactly when the write carried poison or a partial
       write met a poisoned home line. Read lines must be served both from the buffer and by
       RD_ONCE.
   * - t_release_reset_stale (2 seeds)
     - Resets of 1 to 3 cycles with nothing in flight, over committed lines whose write data is
       held, during a half-sent R burst with RD_ONCE outstanding, and over owned lines whose
       snoop answers are held. During the R burst a late read is sent for a line that an agent
       holds, and reset comes 1 to 10 cycles after its RD_ONCE, while the home still recalls the
       line. Each late RD_ONCE must be outstanding at its reset. In the first cycle after each
       reset two of the lines are written again, all eight are read on the writing ID and one is
       snooped. The read must return the new bytes for the rewritten lines and the home's line for
       the rest.
   * - t_release_hammer_shared (2 seeds)
     - Eight lines taken back by agents every 0 to 70 cycles. Full lines on two IDs are held to
       the commit bound, over one line of each ID and two lines that both IDs write, and partial,
       poisoned and relaxed lines on four more IDs share the other four lines with reads on the
       writing IDs and on others. A bounded line must follow a write of its line on the other ID,
       a tracker must starve and IRQ_STATUS.STARVE must be set.
   * - t_release_mix (3 seeds)
     - 30,000 cycles of bursts of every type and size on 24 IDs over 48 shared lines, reads on
       the same IDs, snoops, agent writes with any mask, poisoned beats and home lines, three
       stash windows, STASH_EN switched and counters read under traffic, backpressure and
       hold-offs on every channel, and a reset every 3,000 to 9,000 cycles. Each reset waits up
       to 500 cycles for an RD_ONCE to be outstanding, and at least one reset must find one. Once
       the bridge is idle, COMMIT, STASH, BERR, POISON, SNOOP, SNP_HIT, LOSS, RD_HOME and PERR
       must equal the events seen at the ports since the last reset.
   * - t_release_stray_messages
     - Full and partial writes and reads, with a GRANT, GRANT_D or RD_DATA repeated in the
       cycle after three in ten real ones, and a GRANT_D or GRANT sent for three in ten trackers
       whose OWN or OWN_D was just accepted. Every stray carries another line's data with
       poison. No line may change, PERR must count every cycle with a stray, and PERR_STATUS
       must hold every cause and the last tag.
   * - t_release_chain_limits
     - 600 bursts against a B channel that is ready in 4% of cycles for stretches, first on 40
       IDs and then on 16. An AW whose ID has no burst outstanding may not be taken while 16
       other IDs have bursts outstanding, and no AW while 64 bursts are outstanding. Both
       limits must be reached.
   * - t_repair_pinned_slot
     - Home latency 10 and write data held for 400 cycles. A full line X is written on ID 3
       and commits, a second write of X follows on ID 4 with a 128-line burst behind it that
       leaves OLD_SLOT_RESERVE slots free, then a read of another line on ID 1, which needs a
       read slot, and a read of X on ID 2, which copies X from the buffer. Every write must
       post, every B and R return, and X must read as the first write's bytes. A gap of
       20,000 cycles without B or R fails the test.
   * - t_repair_r_after_b, t_repair_r_after_all_b
     - The device takes R only once every write it issued before the read's AR has its B, or
       only while no write of its waits for B. Write data is held for 400 cycles, two writes
       of line X on IDs 1 and 3 are 60 cycles apart, two 2-line reads of other lines and a
       4-line read from X follow on ID 7. Every B and R must return, the copy of X carrying
       the first write's bytes, with the same 20,000-cycle limit.
   * - t_repair_third_loss, t_repair_third_loss_late_snoop, t_repair_third_loss_late_grant
     - Home latency 10. One covered line on its own ID, its single W beat with strobe holes
       let through after the first loss and before the second grant, and an agent that takes
       the line 2 cycles after each of its first three grants. The variants move the agent to
       20 cycles after the second grant, and delay the home's grants after a second loss to
       30 cycles. The line may lose ownership at most twice, and an OWN_D taken while the
       bridge holds the line after a loss fails the test. It must be written once as WB with
       its byte enables, and LOSS must equal the INV and INV_DATA answers. The three tests
       also run at NTRK = 16 and NCHAIN = 4 (group tb_small of ``make test``,
       ``make -C dv/tb small``).
   * - t_repair_early_rd_data, t_repair_same_cycle_rd_data, t_repair_early_grant,
       t_repair_same_cycle_grant, t_repair_early_grant_d, t_repair_same_cycle_grant_d
     - The request channel is held while an RD_ONCE, OWN or OWN_D is shown. An RD_DATA, GRANT
       or GRANT_D for its tag, with another line's data and poison, is handshaken in the
       cycle after the request is first shown, or in the cycle of the request's handshake.
       Before the request's own answer can come, PERR_STATUS must hold the cause bit and the
       tag, IRQ_STATUS.PERR must be set and PERR must have counted one. The request's own
       answer must then be taken, with no further PERR, and the read must return the home's
       line or the write carry the device's bytes without poison.
   * - t_repair_cut_paced
     - Home latency 70 for OWN and OWN_D. Each of 119 rounds writes 25 partial one-beat lines
       on IDs 2 to 13, paced at the buffer, then a whole stashed line X on ID 1, and releases W
       5 cycles after X's grant. An 8-line read on ID 20 comes 16, 14 and so on to 4 cycles
       before the release, at each read latency from 24 to 40, so that its RD_DATA fall
       around X's last beat. Every round in which X meets the cut-through conditions must
       have its WR_STASH within 4 cycles of its last beat, and at least 40 rounds must meet
       them.
   * - t_repair_cut_blocked
     - Home latency 70 for OWN and OWN_D and 30 for RD_ONCE. Each of 26 rounds writes a
       partial line P on ID 2 (one 32-byte beat, or three 16-byte beats) and then a whole
       stashed line X on ID 1, and reads three lines so that RD_DATA come at d, d+2 and d+3.
       W is released from 6 cycles before d to 6 cycles after it, so that in some rounds P's
       last beat meets an RD_DATA and X's last beat falls between it and the next two. The
       same checks as t_repair_cut_paced apply, with at least 10 rounds meeting the conditions.

Features and tests
==================

Cover point names are those of dv/cover/bnt_iocb_cov.sv, as ``group.coverpoint``.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Rule (interface section)
     - Tests
     - Cover points
   * - Reset: port state in and after a reset cycle, transactions dropped (Clock and reset)
     - Always-on checks. t_corner_reset_owned, t_desc_order, t_cover_reset_states, t_regs
       (register values), t_release_reset_stale (no stale line after reset), t_release_mix.
       tb_trk, tb_ord and tb_snp reset in mid-traffic.
     - cg_reset.*
   * - Bursts and lines: every type, size, alignment, 4 KiB crossing, segments
     - tb_axi_split. t_random, t_corner_4k, t_partial_poison, t_dr1, t_dr11.
     - cg_burst.*
   * - Byte merge within a segment, exact strobes
     - Reference model in every test. tb_axi_split.
     -
   * - AWUSER stash, core, relaxed and WUSER poison
     - tb_axi_split. t_regs (windows, STASH_EN), t_stash_cut, t_partial_poison,
       t_cover_poison_beats, t_dr9 (relaxed).
     - cg_poison.cp_beat, cg_commit.cp_source.relaxed_line
   * - Write order and B: chains, AW waits, B after posts, BRESP
     - tb_axi_split, tb_ord. Reference model in every test. t_desc_order, t_corner_two_chains,
       t_release_chain_limits (AW waits for a chain and for a burst entry).
     - cg_commit.x_chain_losses
   * - Reads and R: same-ID wait, buffer copy, wait for a partial committed line, RD_ONCE,
       R order, RRESP, a copy holding the line's slot and not its tracker
     - tb_axi_split. t_reads, t_dr6, t_smoke, t_random, t_cover_aged_read,
       t_release_read_orders, t_reads_pinned, t_repair_pinned_slot.
     - cg_read.*
   * - Ignored attributes: AxLOCK answered OKAY, AxCACHE, AxPROT, AxQOS, AxREGION
     - t_smoke (exclusive write and read), t_random (AxLOCK on 5% of bursts).
     -
   * - Host-port handshakes and ready outside reset
     - Home model in every test. t_random (backpressure on every channel).
     -
   * - Requests: OWN_D after data, upgrade only without a loss, one tracker per line,
       re-request after the answer, no B waiting for R
     - tb_trk. Home model in every test. t_dr1, t_dr3, t_model_upgrade_snoop,
       t_model_same_line_back_to_back, t_cover_covered_own (OWN_D for a covered line written
       with holes before its request), t_merge_starved_upgrade and t_repair_third_loss with
       its variants (no upgrade after a loss), t_repair_r_after_b and t_repair_r_after_all_b
       (R held until B).
     - cg_snoop.cp_answer_state.inv_upgrading, cg_pool.cp_old_reserve
   * - Request fairness: at most one request of every other tracker and read entry while a
       tracker or read line waits, no wait for a read line without a read slot, read slots in
       the order lines became ready
     - t_meet_request_fair (read lines that wait from a release while every tracker
       re-requests), t_meet_request_fair_slots (read slots held by write data and then freed
       one post at a time with R held, so read turns end for lack of a slot),
       t_release_fair_entries (read lines that find a read entry one at a time),
       t_release_fair_slots (read lines that may take a slot only as held write data posts),
       t_release_fair_trackers (trackers that wait after a loss while every read entry
       re-requests).
     -
   * - Starvation: two losses, head-only OWN, reserved entry, commit in the cycle after the
       grant
     - tb_ord, make formal (f_starve_resv, f_starve_commit). t_corner_starve_full, t_sr4,
       t_model_starved_commit, t_starve_snoop_next, t_cover_chains, t_repair_third_loss and
       its variants (at most two losses).
     - cg_commit.cp_source.starved_grant, cg_commit.x_chain_losses,
       cg_snoop.cp_grant_cycle.starved_grant_wb_pend
   * - Snoop rules by tracker state, and answer timing
     - tb_snp, make formal (f_answer, f_latency). Home model in every test. t_dr2, t_dr8,
       t_sr2, t_snoop_wait, t_model_snoop_blocks_commit.
     - cg_snoop.cp_answer_state, cg_snoop.cp_answer_waiter
   * - Snoop credit, and answers queued in order while the response channel is held
     - tb_snp, make formal (f_owed, f_ready). Home model in every test. t_dr3, t_sr1,
       t_random (response channel ready 90% of cycles).
     - cg_event.cp_snoop
   * - Snoop and grant of one line in one cycle
     - tb_snp. t_corner_snoop_grant, t_model_grant_snoop_same_cycle, t_model_starved_commit.
     - cg_snoop.cp_grant_cycle
   * - Writes: WB, WR_STASH, byte enables, poison of the message
     - tb_ord. Reference model in every test. t_stash_cut, t_sr6, t_dr5, t_dr7.
     - cg_event.cp_stash, cg_event.cp_poison
   * - Commit selection: starved first, strict heads fair, relaxed when no head is ready,
       cut-through, one commit a cycle, commit queue
     - tb_ord, make formal (f_commit_one, f_head_wait, f_post_wait). t_dr9, t_dr10,
       t_cover_aged_read (full queue).
     - cg_commit.cp_source, cg_queue.*
   * - Commit bound under a hammering agent
     - BoundCheck in t_corner_starve_full, t_sr4, t_model_starved_commit,
       t_release_hammer_shared. t_snoop_wait.
     - cg_commit.cp_losses
   * - Invariants: order, ownership, every byte once
     - Reference and home models in every test. make formal (f_order). make model.
     -
   * - Where requests meet (every row)
     - t_corner_two_chains, t_dr1, t_model_same_line_back_to_back (same line), t_reads
       (read and write), t_sr1 (request during an open snoop), t_model_upgrade_snoop,
       t_sr4 (two starved lines), t_meet_pinned_snoop (snoop of a copied line),
       t_repair_pinned_slot and t_repair_r_after_b (later write of a copied line).
     - cg_snoop.cp_answer_waiter
   * - Slot pool and old-data reserve
     - t_dr11, t_sr3, t_random, t_cover_reset_states, t_repair_pinned_slot (pinned slot
       held past its tracker's release while read slots are short).
     - cg_pool.*
   * - Buffer port priorities, aged R read
     - t_sr3, t_cover_aged_read.
     - cg_read.cp_aged
   * - Performance: line rate, snoop answer time, stash within 4 cycles
     - t_line_rate, t_line_rate_snoop, make -C dv/tb full, t_dr8, t_stash_cut, t_dr10,
       t_repair_cut_paced, t_repair_cut_blocked.
     -
   * - Errors: poison sources, dropped GRANT, GRANT_D and RD_DATA
     - t_partial_poison, t_dr7, t_sr6, t_regs (protocol errors), t_release_read_orders
       (RRESP of reads after partial and poisoned writes), t_release_stray_messages (messages
       dropped under traffic), t_repair_early_* and t_repair_same_cycle_* (a message
       handshaken before or in the cycle of its request's handshake).
     - cg_event.cp_perr_*, cg_read.cp_rresp
   * - Registers: map, access rules, windows, counters, held word, interrupts
     - t_regs, t_random (windows), t_release_mix (counters after resets).
     - cg_access.*, cg_window.*, cg_counter_read.*, cg_control.*, cg_event.*

Cover points
============

The cover points are SystemVerilog covergroups in dv/cover/bnt_iocb_cov.sv, bound into
bnt_iocb by dv/cover/bnt_iocb_bind.sv. They read the ports, the tracker state vector
(trk_t), the ready-to-commit vector, the chain heads and the events between the units at
bnt_iocb level. They are compiled into the harness only for ``make coverage``, with
Verilator's ``--coverage-user``. Every bin is a cover point, including each bin of a cross.
Two counts are kept by the cover module itself: the free slots, from the slot takes and
returns between the units, and the AXI ID of each burst table entry, from AW order and the
allocation of each burst's last segment, which tells whether a read waits behind a write of
its ID.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Bins
   * - cg_snoop
     - Answer against the state of the line's tracker that is not waiting for a predecessor,
       in the decision cycle: MISS with no tracker, idle (no request), requested or posted,
       INV when owned or upgrading, INV_DATA when holding old data, WB_PEND when committed.
       Every answer while a same-line successor waits. A snoop in the handshake cycle of a
       GRANT (INV), a GRANT_D (INV_DATA) or a starved line's GRANT (WB_PEND).
   * - cg_commit
     - Commit source: starved grant, cut-through, strict head, relaxed line off the head.
       Losses 0, 1 and 2 (a starved commit) crossed with every chain.
   * - cg_queue
     - The commit queue empty and full (CQ_DEPTH committed lines not posted), and full while
       a ready head waits.
   * - cg_burst
     - Burst type crossed with size. Type against alignment (line, size within the line, not
       size aligned). For INCR, size and alignment crossed with 4 KiB crossing, and 4 KiB
       crossing crossed with a partial first and a partial last line.
   * - cg_poison
     - Poison on a single beat, and on the first, a middle and the last beat of a burst.
   * - cg_read
     - A read held behind a same-ID write, a read line served from the buffer and from the
       home, buffer reads for R granted at once, after waiting and after AGE_LIMIT cycles,
       and an R beat with SLVERR.
   * - cg_pool
     - Free slots down to OLD_SLOT_RESERVE (W and reads get no slot) and down to 5 (no slot
       is offered at all), and a line that gives up its old data for byte enables.
   * - cg_access, cg_window, cg_counter_read, cg_control, cg_event
     - Read and write of every register kind, PSLVERR, an access to every window, every
       counter read nonzero, CNT_CLR, W1C of IRQ_STATUS and PERR_STATUS, o_irq, and the
       event of every counter, interrupt cause and dropped-message cause.
   * - cg_reset
     - A reset after a run that finds trackers idle, requested, owned, upgrading, holding
       old data, committed, posted, waiting on a predecessor, and none active.

Coverage gate
=============

``make coverage`` builds the unit testbenches and the harness with line and branch coverage
under build/coverage, runs the same seeds and list as ``make test``, and runs dv/coverage.py.
A source point counts as reached when any instance in any run reached it. The target fails
when a run fails that is not in dv/known_issues.txt, when a run leaves no coverage file,
when the RTL's line or branch coverage after exclusions is below 90%, when a cover point was
never hit, or when an exclusion in dv/coverage_exclusions.txt no longer matches its source
line or excludes no point. It prints the figures of each RTL file and the hit count of every cover point, and
writes build/coverage/cover_points.txt and the uncovered RTL points.

.. list-table:: Results of make coverage
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Target
     - Measured
   * - RTL lines reached, after exclusions
     - 90%
     - 100.0% (376 of 376)
   * - RTL branches reached, after exclusions
     - 90%
     - 99.2% (587 of 592)
   * - Cover points hit
     - every one
     - 289 of 289

Not checked
===========

* An aged merge no longer exists. A partial line is merged with its old data as the commit
  queue reads it, and AGE_LIMIT applies to R reads only, so there is no cover point for it.
* The clear of bnt_buf's data-slot offer on a take that loads no new offer is excluded from
  the coverage figures, because a take always leaves a free slot to load (the assertion
  a_wtake_reload checks this in simulation). The aged R read that waits at the age limit
  behind snoop data is reached by t_cover_aged_snoop.
* Request fairness is checked in windows that the harness can bound from the ports. A read
  line's wait is taken to start no earlier than 16 cycles after the post that frees its
  slot (and, in t_release_fair_slots, 8 cycles after the R beat that frees a read slot), and a
  tracker's wait from the cycle after the handshake of its first INV, so waits that start
  inside bnt_rd's lookup are not checked. A tracker's first request, whose wait starts at an
  allocation that the ports do not show, is not checked, nor a request after a second loss,
  which a starved tracker makes only as its chain's head. The 2-cycle request figure is
  checked by no test and enters only through the commit bound that BoundCheck measures.
* BoundCheck takes t0 from the ports, as the latest of two cycles after the line's W beat, one
  cycle after the post of the line ahead in its chain, and two cycles after the post of the
  line's earlier write on any ID (a write dropped by reset leaves nothing to wait for). Commits
  are not seen at the ports, so a head's count starts at the post of the line ahead rather than
  at its commit, and each write is measured to its write-data message with the commit-to-post
  time of 2 CQ_DEPTH + 1 cycles added to T.
* The snoop credit is checked at the ports only in that o_hp_snp_ready stays high while the
  home takes every response at once. That it falls at exactly four unanswered snoops is
  checked by an assertion in bnt_snp, in simulation.
* No test checks the cycles in which o_wready must be high, because the specification lets
  it fall for free slots and for a segment that waits for the buffer's write port.
* The harness list runs at NTRK = 128 and NCHAIN = 16 only. ``make -C dv/tb small`` runs the
  tests of dv/tb/tests_small.list (t_repair_third_loss and its two variants) in the NTRK = 16,
  NCHAIN = 4 build. The formal size (4 and 2) is run by the unit testbenches and make formal,
  not by the harness. t_repair_pinned_slot counts on 128 trackers and 128 slots to bring the
  free slots down to the old-data reserve, so it has no meaning at the smaller size.
* The 64-bit counters are not run past 2^32 events, so the carry into the high word is not
  reached.
* The home obligations are assumptions. The harness home keeps them and does not test the
  bridge against a home that breaks them.
* Coverage, ``make -C dv/tb full`` and ``make -C dv/tb sweep`` run in Verilator only. The
  unit testbenches and the harness list of ``make test`` run in Verilator and in the second
  simulator.
* Placement and routing (``make pnr``) lay out each unit alone at NTRK = 16 and NCHAIN = 4.
  The gate-level run (``make gls``) runs t_smoke alone on the synthesized netlist at that
  size, not on a routed one.
