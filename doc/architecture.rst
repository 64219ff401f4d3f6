===========================
Benitoite-IOCB architecture
===========================

bnt_iocb turns AXI4 writes and reads into coherent line transactions on the host port. A
write burst is split into line segments, and every segment gets a tracker, which is register
state read by every unit. A tracker requests ownership of its line as soon as its address is
known, while its data arrives and while older lines of its chain wait for their turn. Line
data lands in a buffer of 128 slots of 64 bytes that are allocated apart from the trackers.
Every AXI ID with writes outstanding is mapped to an ordering chain, and a line commits only
when it holds its chain's token. Snoops use a CAM port of their own and are answered from
live tracker state and the buffer in a fixed three cycles.

The block runs on one clock, i_clk, at 425 MHz on ASAP7, with one synchronous active-low
reset. A logic stage has about 2.2 ns. What is seen at the ports is specified in the
Benitoite-IOCB interface document, which this document follows in its terms.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Job
   * - bnt_axi_in
     - AW, W and AR acceptance. ID to chain mapping, the burst table, and the splitter that
       cuts every burst into line segments, one a cycle. Stash resolution against CTRL and
       the windows. W staging and beat merge. B in per-ID order and R in AR order.
   * - bnt_trk
     - The trackers. Allocation from a free pool, tracker state, the same-line tail flag and
       predecessor wait, release. The two-stage line-address CAM with a request-side port and a
       snoop port. The ready-to-commit vector.
   * - bnt_req
     - The request channel. Issue of OWN, OWN_D and RD_ONCE, old-data slot reservation,
       upgrades, the byte-enable fallback and the starvation rule. Decode of the response and
       read-data channels into grant events and inbound buffer writes, and the check that a
       tag is waiting.
   * - bnt_ord
     - Per-chain linked lists and tokens, commit selection, cut-through, the commit queue and
       its merge of a partial line with its old data, the write-data channel, posting and
       unlinking.
   * - bnt_snp
     - The snoop pipeline, the snoop rules, loss events, commit blocking and the snoop
       response channel.
   * - bnt_buf
     - Line data and byte masks in register-file macros behind a RAM wrapper, per-slot poison,
       the slot pool and its reservation rules, and port arbitration.
   * - bnt_rd
     - Read lines. Lookup, service from a committed line in the buffer, wait for a partial
       committed line to post, RD_ONCE through read entries and read slots.
   * - bnt_csr
     - APB registers, stash windows, counters and interrupts.

Shared types, opcodes, sizes and the fill and encode helpers are in bnt_pkg. The top level
bnt_iocb wires the units and holds the o_hp_active register.

.. list-table:: What passes between units
   :header-rows: 1
   :widths: 22 40 38

   * - From, to
     - Signals
     - Carries
   * - bnt_trk to every unit
     - o_trk, o_cready
     - live tracker state and the ready-to-commit vector
   * - bnt_axi_in, bnt_trk
     - alloc valid, ready, seg, idx
     - one segment allocated per handshake
   * - bnt_buf, bnt_axi_in
     - wslot vld, idx, take
     - a data slot for a segment's first beat
   * - bnt_axi_in to bnt_buf, bnt_trk, bnt_ord
     - wseg valid, ready, idx, slot, mask, poison, data
     - a whole segment written to its data slot (data_done)
   * - bnt_ord to bnt_axi_in
     - commit valid, burst, post valid, burst
     - per-burst commit and post counts for the read wait and for B
   * - bnt_axi_in, bnt_rd
     - rline valid, ready, laddr, rdat valid, ready, data, poison
     - read lines in AR order and their data
   * - bnt_snp, bnt_trk
     - scam valid, laddr, match
     - snoop CAM port
   * - bnt_rd, bnt_trk
     - rlook valid, ready, laddr, done, hit, idx
     - read lookup on the request-side CAM port
   * - bnt_req to bnt_trk
     - issue, beonly, grant
     - request events
   * - bnt_buf, bnt_req
     - oslot vld, idx, take, ind valid, slot, data, poison
     - old-data slots and inbound data writes
   * - bnt_ord, bnt_req
     - head, starve_ok, starve_take, grant
     - chain heads and starved commit-queue reservations
   * - bnt_ord to bnt_snp
     - starve_commit, starve_idx
     - the starved commit of this cycle, which a snoop deciding in it answers WB_PEND
   * - bnt_snp to bnt_trk, bnt_req
     - loss, rereq
     - ownership lost, response handshaken
   * - bnt_snp to bnt_ord
     - snp_blk
     - commit block in the decision cycle
   * - bnt_snp, bnt_buf
     - sbuf req, slot, rdata, rpoison
     - old data for INV_DATA
   * - bnt_ord, bnt_buf
     - cbuf req, slot, gnt, rdata, rmask
     - commit queue reads
   * - bnt_ord to bnt_trk
     - commit, post, unlink
     - commit, post and chain events
   * - bnt_trk to bnt_buf
     - rel idx, data slot, old vld, old slot
     - slots returned at release
   * - bnt_rd, bnt_buf
     - rslot vld, idx, take, rfree, rbuf req, slot, gnt
     - read slots and R buffer reads
   * - bnt_rd, bnt_req
     - rdreq valid, ready, entry, laddr, queue, more, rd_wait, rd_slot, rdd valid, entry,
       poison
     - RD_ONCE issue and RD_DATA arrival
   * - bnt_rd to bnt_buf
     - pin, unpin, slot
     - a read holds a committed line's data slot
   * - bnt_csr to bnt_axi_in
     - stash_en, win
     - stash control and windows
   * - every unit to bnt_csr
     - cnt_ev, irq_ev, perr, perr_tag
     - counter and interrupt events

Tracker state
=============

A tracker's state is a trk_t held in registers by bnt_trk and read by every unit. Every
change is made by one of the events below and is visible in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - act
     - allocated
   * - laddr, chain, burst
     - line address, ordering chain and burst table entry of the segment
   * - relaxed
     - may commit without the token
   * - stash, core
     - stash decision and target core, resolved by bnt_axi_in when the segment is split
   * - covered
     - the segment covers all 64 bytes of the line by address
   * - last
     - last segment of its burst
   * - tail
     - youngest tracker of its line
   * - wait_pred
     - waiting for the release of its same-line predecessor
   * - own
     - ownership, IDLE, PEND (request outstanding) or HELD
   * - need_d
     - the line needs old data. Set at allocation when not covered, or at data_done when
       covered, the mask is partial and the tracker has never lost ownership.
   * - upg
     - an upgrade OWN_D is outstanding while the tracker holds the line
   * - old_vld, old_slot
     - an old-data slot is reserved, and its index
   * - old_here
     - the GRANT_D data of the current grant is in the old-data slot
   * - data_done, data_slot
     - the segment is written, and the index of its data slot
   * - full
     - the segment's byte mask is all ones
   * - be_only
     - the line will be written as WB with byte enables. Set by the beonly event, or at
       data_done when covered, the mask is partial and the tracker has lost ownership.
   * - wpoison
     - a W beat of the segment was poisoned
   * - opoison
     - the current GRANT_D was poisoned
   * - losses
     - ownership losses, 0 to 2, saturating
   * - starved
     - two losses taken
   * - rereq_wait
     - lost, waiting for the snoop response handshake
   * - committed, posted
     - commit and post done
   * - unlinked
     - the chain's head has moved past the tracker

A tracker is ready to commit when it holds ownership, has no upgrade outstanding, has its
data written, is not committed, and its line is whole or will be written with byte enables:

.. code-block:: text

   o_cready[i] = act & own == HELD & !upg & data_done & !committed &
                 (full | (need_d & old_here) | be_only)

o_cready is computed from the tracker registers, so it reflects every event up to the
previous cycle.

Events
======

Every event is a single-cycle pulse, and the state change it causes is visible in the next
cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 54

   * - Event
     - From
     - To
     - Effect
   * - alloc
     - bnt_axi_in, bnt_trk
     - bnt_ord
     - Tracker o_alloc_idx is allocated for the segment. bnt_ord appends it to the segment's
       chain.
   * - wseg handshake
     - bnt_axi_in, bnt_buf
     - bnt_trk, bnt_ord
     - The segment is written into its data slot with its mask and poison (data_done). bnt_ord
       may cut through.
   * - issue
     - bnt_req
     - bnt_trk
     - A request is loaded into the request output register. own goes to PEND, or upg to 1
       for an OWN_D while HELD. With old_new, an old-data slot is taken in this cycle
       (old_vld, old_slot).
   * - beonly
     - bnt_req
     - bnt_trk
     - The line will be written as WB with byte enables.
   * - grant
     - bnt_req
     - bnt_trk, bnt_ord
     - The handshake cycle of a GRANT or GRANT_D. own goes to HELD and upg to 0. With data,
       old_here is set and opoison takes the message's poison.
   * - loss
     - bnt_snp
     - bnt_trk, bnt_req
     - The decision cycle of an INV or INV_DATA. own goes to IDLE, or to PEND during an
       upgrade. old_here is cleared, losses increments, starved is set at 2, and rereq_wait
       is set.
   * - rereq
     - bnt_snp
     - bnt_trk
     - The INV or INV_DATA response was handshaken. rereq_wait is cleared.
   * - snp_blk
     - bnt_snp
     - bnt_ord
     - In the decision cycle, every tracker whose line matched must not commit.
   * - commit
     - bnt_ord
     - bnt_trk, bnt_axi_in
     - committed is set. The burst's commit count advances.
   * - post
     - bnt_ord
     - bnt_trk, bnt_axi_in, bnt_rd
     - The write-data handshake. posted is set. The burst's post count advances.
   * - unlink
     - bnt_ord
     - bnt_trk
     - The chain's head has moved past these trackers.
   * - pin, unpin
     - bnt_rd
     - bnt_buf
     - A read takes or lets go of a committed line's data slot.
   * - release
     - bnt_trk
     - bnt_buf
     - The tracker is freed, and its data slot and old-data slot (if old_vld) return to the
       pool. Release needs posted and unlinked, and never waits for a read. A data slot that
       a read holds stays out of the pool until the read lets go of it.

A home message is taken in its handshake cycle. bnt_req decodes the tag of a GRANT or
GRANT_D combinationally into the grant event of that cycle, so a snoop handshaken in the same
cycle decides, in the next cycle, on the granted state. bnt_ord forms in the grant's cycle
whether the grant names a starved head, and registers that as the next cycle's starved
commit.

CAM
===

bnt_trk compares line addresses of all trackers on two ports, in two stages. The split of
the 58-bit compare and its reduction over the stages is left to bnt_trk's design.

The snoop port takes i_scam_valid and i_scam_laddr, which are the snoop channel's handshake
and address in the handshake cycle. o_scam_match is registered and is valid in the next
cycle, the decision cycle, with one bit for every active tracker whose line address matches.

The request port serves allocation lookups and read lookups. An allocation lookup finds the
line's tail, the youngest active tracker of the same line, including allocations that are
still inside the CAM's stages. The new tracker becomes the tail, takes the old tail as its
predecessor and sets wait_pred. The link is checked against the predecessor's identity when
it is made, so a predecessor released during the lookup is not waited on. A read lookup
(i_rlook_valid, i_rlook_laddr) returns its result two cycles later on o_rlook_done,
o_rlook_hit and o_rlook_idx, where idx is the line's tracker that is not waiting for a
predecessor.

Write path
==========

AW acceptance maps the ID to a chain and enters the burst in the burst table. The splitter
then issues one segment a cycle, with no dead cycle between bursts, except one cycle after
loading an INCR burst whose first line is the last before a 256 KiB boundary and which goes
on past it: the carry into the upper part of the line address is taken from a register,
which lags a load by a cycle. Every segment allocates a tracker. bnt_trk keeps two free
trackers prefetched for allocation. A free tracker is picked in two levels, the lowest free
tracker of a group of 16 chosen in the previous cycle, so no pick spans all trackers in one
cycle. The group choice passes over a group whose last free tracker is picked in the same
cycle, so the chosen group always holds one. The segment carries the line address, chain,
burst, relaxed bit, resolved stash and core, the covered flag and the last flag.

A data slot is taken from the pool at a segment's first W beat. The beats before a segment's
last merge in a staging register, byte by byte under their strobes. The last beat is merged
into the W path's output register, and is taken only in a cycle in which that register is
empty or written, so every segment is offered to the buffer in the cycle after its last beat
and never waits behind an earlier segment, as the cut-through needs. The segment is written
to its slot once, with its byte mask and poison. That write is the wseg handshake and sets
data_done. At line rate the buffer's write port carries one segment a cycle. The depth of
the W input path and the way beats that lead their AW are held are left to bnt_axi_in's
design.

bnt_axi_in counts commits and posts per burst. It sends B once every line of a burst has
posted, in AW order per ID, with SLVERR when a W beat of the burst was poisoned. A burst's
count of segments is known once the splitter has finished it. The burst of a commit event
arrives late in its cycle, so bnt_axi_in registers its decode and counts it a cycle later. A
done flag is kept ready for either outcome of that pending commit, so a read that waits on
the burst still sees the commit in the next cycle.

Requests
========

bnt_req reads tracker state and issues one request a cycle into the request output register.
A tracker is eligible when it is active, not waiting for a predecessor, not waiting for a
snoop response handshake, and either holds no ownership and has no request outstanding, or
needs an upgrade. The opcode follows these rules:

* A covered line requests OWN, unless its segment is already written with a partial mask
  when the request is issued and it has no loss (need_d), in which case it requests OWN_D as
  below.
* A line that is not covered requests OWN_D once its segment data is written, and reserves an
  old-data slot when the request is issued. Asking only after the data is written means every
  old-data slot belongs to a line that can finish without more W, so W and old data cannot
  hold each other's slots.
* A covered line that holds ownership, has no loss (losses = 0) and is not committed, and
  whose mask turns out partial, sends OWN_D while it holds the line (upg). A covered line
  whose segment is written with a partial mask after a loss is marked be_only at data_done,
  before its grant, so it requests OWN and is ready at its grant. A second loss therefore
  never falls during an upgrade, and every starved request is an OWN issued under the
  starvation rule.
* A line that needs old data and cannot have an old-data slot requests OWN, or gives up its
  upgrade, once it is its chain's head. It is marked be_only.
* A starved line requests only while it is its chain's head (o_head) and its data is written,
  always with OWN, and only when bnt_ord offers it a commit-queue entry (o_starve_ok). The
  issue takes that entry (o_starve_take). It is written as WB with byte enables unless its
  mask is full.

Read entries offer RD_ONCE requests through rdreq. The interface requires requests to be
issued fairly among trackers and read entries, and a request with no competition to be
presented within 2 cycles of the first cycle in which its tracker may request. bnt_req picks
by round robin over the trackers and one read request bit and registers the pick. From the
next cycle on the pick is checked against live state. A pick that still holds is loaded into
the request output register once that register is free, a pick that no longer holds is
dropped, and a new pick is made in the cycle the old one leaves. The head flags it reads come
from bnt_ord's registered head vector.

bnt_rd presents one read line at a time and keeps a registered count of the lines waiting
behind it (rdreq queue). Lines are presented in the order in which their lookups found that
they need RD_ONCE, kept in a FIFO of entry indices, and a line takes its read slot as it is
presented. AR order would let a line that waited for a post, and looked up again, pass lines
already counted into a read turn. When the read bit wins, bnt_req starts a read turn that
may issue every line waiting at that moment, which is the presented line and the queue
count, so at most NUM_RD lines. After each RD_ONCE the read bit is picked again without a
round-robin pick while the turn has lines left and bnt_rd can present another line with a
read slot (rdreq more). The pointer stays past the read bit, so the trackers take their lap
when the turn ends. Lines that join during a turn enter the FIFO behind those counted and
wait for the next turn. A turn that ends for lack of a read slot leaves lines that no longer
wait in the interface's sense, because a read slot returns only once its line has been read
out for R. While a read line waits, every tracker thus issues at most once, and
while a tracker waits, every read entry issues at most once. A tracker waits behind at most
NTRK - 1 tracker requests and NUM_RD read requests, the Q term of the commit bound.

Every round-robin arbiter over more than 16 requests (this one, the relaxed arbiter, the
release pick, the merge pick and the B response pick) finds the first group of eight that
holds a request above the pointer, then the first request in that group. The grants follow
the order of one flat round robin, and each late select drives one group of eight or the
vector of groups instead of every request.

On the response channel a GRANT for a tracker with an OWN outstanding becomes the grant
event. On the read-data channel a GRANT_D becomes the grant event with data, and its data and
poison are written to the tracker's old-data slot through the inbound write, which is never
stalled. An RD_DATA is written to its read entry's slot (rd_slot) and signalled to bnt_rd on
rdd. A message whose tag is not waiting raises its bit of o_perr with the tag on o_perr_tag
and changes nothing else.

Ordering
========

bnt_ord keeps each chain's trackers in a linked list in allocation order. The token belongs
to the head, the oldest uncommitted line of the chain. o_head marks the head of every chain.
A relaxed line may commit without the token. Once it has committed, the head passes over it,
one hop a cycle, so a strict line still waits for every earlier line of its chain. As the
head moves past trackers, bnt_ord raises their bits of o_unlink.

Commit selection does not search the trackers in one cycle, and it starts at flops. The
first stage of bnt_ord registers o_cready, so the vector it selects from shows the tracker
state of the previous cycle. The other tracker fields it reads (committed, relaxed, burst) are
registers of bnt_trk already. Each chain keeps a registered head-ready flag, formed from the
registered o_cready of the head that follows this cycle's commit, and a prefetched next head.
Strict commits are chosen by a 16-way arbiter over the head-ready flags, and relaxed lines
come from a separate arbiter that takes the commit slot only when no head is ready. At most
one line commits a cycle.

The flag is also cleared for a line that has committed, does not hold ownership or is
blocked by a snoop in the cycle the flag is formed, and for the relaxed arbiter's pick, which
may commit in that cycle. These are flops of bnt_trk, bnt_snp and the relaxed arbiter. A flag
is therefore stale only when a snoop blocks its head in the cycle the head is picked.

The picked head is then checked against live state. In parallel with the arbiter each chain
forms, from o_cready and snp_blk of its head in this cycle, whether the head may commit now,
and only a pick that passes commits. A tracker therefore commits in cycle t only if o_cready
is set for it in cycle t and its snp_blk bit is clear, so a loss in cycle t stops its commit
from cycle t+1 on. A pick that fails the check leaves the cycle without a commit. The arbiter
moves past a pick only when the pick had the commit slot, that is when no starved commit,
cut-through, full queue or reservation of the last entry took the cycle, whether the live
check then passed or not. A blocked head therefore costs one pick per round, and a head that
loses the slot to another source keeps its turn. A chain can commit in consecutive cycles,
because the flag of its next head comes from the prefetched head's registered state and that
head is checked live like any other.

The one exception to the live check is a starved line, which commits in the cycle after its
grant's handshake and uses the commit-queue entry reserved for its chain. The registered
vector, the registered starved commit and the head-ready flags are reset, so a GRANT taken
at a reset edge, or a starved commit due one cycle after the reset, is dropped with the rest
of the bridge's state. For the commit bound in the interface, the arbiter passes over a
ready head at most once per other chain, and a ready head with no competition commits within
3 cycles of its grant's handshake: one cycle for the grant to reach the tracker, one for the
registered o_cready and one for the registered head-ready flag.

Besides each chain's head index, bnt_ord keeps the heads of all chains as a registered
vector, which drives o_head, and the chain of every tracker from its allocation. A chain's
head is then a one-hot vector formed from flops, and the per-chain reads of tracker state
(committed, o_cready, snp_blk, starvation and burst) are and-or trees over it, with no decode
of a head index.

The relaxed arbiter picks one cycle ahead. It keeps a registered vector of the relaxed lines
that are ready and are not heads, picks one line from it by round robin, and registers the
pick. In the next cycle the pick commits only if o_cready is still set for it and its
snp_blk bit is clear. The line it picked is left out of the following pick.

In the grant's cycle bnt_ord looks the granted tracker up in the head vector, in the
starved-ready vector (starved, data written, not committed, and full or be_only) and in the
chain of every tracker, and registers whether the grant names a starved head, together with
that head's chain. In the next cycle the registered flag commits the line ahead of every
other source and moves its chain's head like any other commit. The head cannot move in
between, because a starved line requests only as its chain's head and cannot commit before
it holds the line. A snoop that decides in the commit's cycle does not block it. bnt_snp
takes the registered starved commit and its index and answers WB_PEND for that line, which
is the answer the commit makes true. The starved commit therefore leaves bnt_ord from a
register, and no path runs from the chain heads through bnt_snp's decision.

A starved issue reserves a commit-queue entry in the cycle it is picked, late in bnt_req. The
other commit sources are formed with the room before that reservation, and a reservation of
the last free entry holds them in the last select. Each chain forms its next state both with
and without the cycle's commit, and that hold picks one of the two in the last step.

A commit pushes the line into the commit queue (CQ_DEPTH entries) and passes the token on.
The queue entry is filled in the cycle after the commit from the tracker registers, selected
by the registered tag, so the 128-way select sits on neither the commit path nor the queue
head. A committed line takes no further grant and no loss, so the fields it reads no longer
change until the release.

.. list-table:: Commit queue entry
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - tag
     - tracker index
   * - data slot, old-data slot
     - data_slot, old_slot
   * - merged
     - need_d & old_here & !full & !be_only & !starved
   * - masked
     - !full & !merged, the byte enables are the stored mask
   * - poison
     - wpoison | (merged & opoison)
   * - op
     - WR_STASH when stash & (full | merged) & !be_only & !poison, otherwise WB

Every line but a merged one is read from its data slot once, with its mask. A merged line is
read twice, its data slot first and then its old-data slot, on two grants of the read port
that need not be consecutive. The data and mask of the first read wait in a hold register
until the second read's data arrives. Each byte of the message is then the device's byte
where the mask is set and the old byte elsewhere, and the byte enables are all ones. A
starved line that holds old data from a GRANT_D is not merged and goes out with its mask, as
the interface's starvation rule asks. The address, core and burst are read from the tracker
by the registered tag at the line's last read. The write-data handshake is the post event.
The queue is a single FIFO, so the home receives every chain's lines in commit order.

The GRANT_D data lands in the old-data slot in the cycle after the grant's handshake. The
line commits no earlier than that cycle and the queue reads the slot at least four cycles
after the commit, so the read always finds the new data. A GRANT_D whose tag has no OWN_D
outstanding writes nothing.

A head cuts through when it is ready as its segment is written and no committed line is
waiting to post. The queue counts a line from its commit to its post, so a merged line
between its two reads also holds a cut-through back. It commits in the wseg handshake cycle,
and its write-data message is built from the segment's data on the wseg bus through a
bypass, while the buffer is written in parallel. This keeps the stash request within 4
cycles of the line's last W beat. A snoop block in that cycle stops the cut-through like any
other commit.

Snoop pipeline
==============

A snoop never touches the request side. It takes the same three cycles for every answer.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Cycle
     - Stage
     - Work
   * - t
     - handshake
     - The snoop address goes straight from the port to the CAM's snoop port.
   * - t+1
     - decision
     - The registered match is reduced to the tracker that is not waiting for a predecessor.
       Its live state, with a grant of cycle t already applied, and the starved commit of this
       cycle select the answer. snp_blk stops the commit of every matched tracker in this
       cycle, except a starved commit. An INV or INV_DATA raises the loss event. For INV_DATA
       the buffer read of old_slot is issued at top priority and is never refused.
   * - t+2
     - response
     - The buffer data arrives, and the response register is loaded with opcode, tag, data
       and poison.
   * - t+3
     - output
     - o_hp_sr_valid is high when the response register was free.

.. list-table:: Snoop rules in the decision cycle
   :header-rows: 1
   :widths: 50 16 34

   * - Tracker state
     - Answer
     - Afterwards
   * - the starved commit of this cycle
     - WB_PEND
     - unchanged
   * - none, or own is not HELD, or posted
     - MISS
     - unchanged
   * - own is HELD, not committed, old_here clear
     - INV
     - loss
   * - own is HELD, not committed, old_here set
     - INV_DATA with the data and poison of old_slot
     - loss
   * - committed, not posted
     - WB_PEND
     - unchanged

When the response register is still held by an earlier answer, the new answer waits in a
response queue behind it. o_hp_snp_ready is a credit, so the snoops in the pipeline and the
queue never overflow it. The queue's depth is left to bnt_snp's design. The rereq event
follows the handshake of an INV or INV_DATA response.

Line buffer
===========

Eight fakeregfile_128x64 macros hold the 128 slots of 64 bytes, and a ninth holds the 64-bit
byte mask of each slot. The macros are one-read one-write with a bit write mask and sit
behind the RAM wrapper. One slot write and one slot read can take place every cycle. Reads
are synchronous, so data appears on o_rdata, o_rmask and o_rpoison in the cycle after the
read is granted. A read in the same cycle as a write of the same slot returns the new data.
The macro's read of a word written at the same edge is not characterized, so the RAM wrapper
keeps the last write's data in registers and, in the data cycle, compares the registered
read and write addresses to select it. The snoop's read request, which arrives late from
bnt_snp's decision, then only reaches the read address registers and the macros' read pins.
Poison is kept per slot.

Slots are taken from one free pool under these rules:

* A data slot is taken at a segment's first W beat (o_wslot).
* A data slot is offered only while more than OLD_SLOT_RESERVE slots stay free, so lines that
  hold their data can always take an old-data slot.
* An old-data slot is taken when an OWN_D is issued (o_oslot). It is offered while more than
  five slots are free, counting the three offers, so its pick never meets another offer's.
* A read slot is taken when bnt_rd presents a line for RD_ONCE (o_rslot), and at most NUM_RD
  slots are held by reads. It is offered while more than OLD_SLOT_RESERVE + 2 slots are free.
* Release returns a tracker's data slot and, if old_vld, its old-data slot. A data slot
  pinned by a read at the release stays held, and returns when the read unpins it. rfree
  returns a read slot in the cycle after its line is read out for R.

A pin can only name the data slot of a committed, unposted tracker, which cannot be released
in the pin's cycle or the next, so a pin never meets the release of its own slot. Every read
entry holds at most one slot, a read slot or a pinned data slot, so reads hold at most NUM_RD
slots of each kind. A pinned slot was a write's slot and is not taken from the pool, so pins
never lower the free count that W, old data and read slots are offered against.

Every write fills a whole slot and its byte mask, which is all ones for inbound data. A line
that needs old data keeps its W data, with the mask, in its data slot and the GRANT_D data,
with its poison, in its old-data slot. The old-data slot is not written again for that
grant. An INV_DATA answer reads it before the commit and the commit queue after it. A loss
clears old_here, and the next GRANT_D overwrites the slot.

.. list-table:: Buffer port priorities, highest first
   :header-rows: 1
   :widths: 50 50

   * - Write port
     - Read port
   * - inbound data (GRANT_D, RD_DATA), never stalled
     - snoop data, never refused
   * - W segment
     - aged R read
   * -
     - commit queue
   * -
     - R read

An R read ages when it has waited AGE_LIMIT cycles. At line rate the write port carries one
W segment a cycle and the read port one commit-queue read a cycle. A merged line takes two
writes (W and GRANT_D data) and two reads (data slot and old-data slot), so merged lines can
pass at one every two cycles. Grant data and R reads use the cycles left, and W is held off
while inbound data takes the write port. A partial W segment is also held while the pace
count is above 16. Each partial segment written adds two to the count and every cycle takes
one off, so a run of more than 16 partial segments alternates with its old data, instead of
returning as a run of grants that holds W off while its lines wait for the commit queue with
two slots each. The way waiting times are kept is left to
bnt_buf's design.

Reads
=====

bnt_axi_in records, at each AR handshake, the AW bursts already accepted on the same ID,
counting an AW of the same cycle. The read waits until all of them have committed and is then
split into read lines for bnt_rd, in AR order.

bnt_rd looks each line up on the CAM's request port. A hit on a committed, unposted tracker
whose 64 bytes were all written by the device (full) is copied from the buffer, and the
tracker's data slot is pinned until the copy is read. The pin holds the slot and not the
tracker, so the tracker is released at its post as usual and a later write of the line never
waits on R. Several entries can pin one slot, and the last of them to be read out unpins it. A hit on a committed, unposted tracker that does
not hold the whole line waits until it posts. Every other line takes a read slot and a read
entry and sends RD_ONCE. bnt_rd tells bnt_req which entries wait for RD_DATA (rd_wait) and
where their slots are (rd_slot). bnt_req takes an RD_DATA only for an entry in rd_wait whose
RD_ONCE has left the request output register in an earlier cycle, as it takes a grant only
for a request handshaken in an earlier cycle. Read data returns to bnt_axi_in in AR order on rdat, with
poison, and bnt_axi_in builds the R beats. A read takes a slot only after its same-ID wait
ends, so reads never hold slots that older writes need.

Registers
=========

bnt_csr is the APB slave. It holds CTRL, the interrupt status and enable, PERR_STATUS, the
eight stash windows (passed to bnt_axi_in as win_t with line-address bounds) and the twelve
64-bit counters, which count the cnt_ev pulses. The pulses are registered before the counters,
because some of them are formed late from input ports such as i_rready, so a counter shows an
event two cycles after it. Each counter adds in two 32-bit halves, the high half taking the
carry one cycle after the low half. o_irq is registered. The register map is in the interface
document.
