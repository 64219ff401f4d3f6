=========================
Benitoite-IOCB interface
=========================

bnt_iocb is an I/O-coherent bridge between a device that writes and reads over AXI4 and the
coherent fabric of a host processor. Device writes are split into 64-byte lines. Every line
takes a tracker, which asks the home node for ownership of the line as soon as the line's
address is known, long before the line's turn to be written. A line is written to the home
when it holds ownership, its data is complete and it holds the ordering token of its AXI ID,
so a descriptor is never seen before the data written ahead of it on the same ID. A line can
be sent as a stash request that places it in the L2 of a chosen core. Device reads are sent
to the home as read-once requests, or are served from the bridge's buffer while a committed
line is still held there. Snoops from the home are answered from tracker state in a fixed
three cycles and never wait for requests. Registers are on APB. The microarchitecture is
described in the Benitoite-IOCB architecture document.

Parameters and terms
====================

bnt_iocb is parameterized by NTRK and NCHAIN. Every other size is fixed in bnt_pkg. The
design must also work at NTRK = 4 and NCHAIN = 2, the size for formal proofs.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Name
     - Default
     - Meaning
   * - NTRK
     - 128
     - Write line trackers. A tracker index is the tag of an OWN or OWN_D request.
   * - NCHAIN
     - 16
     - Ordering chains, one per AXI ID with writes outstanding.
   * - NUM_SLOT
     - 128
     - Line slots of 64 bytes in the buffer (8 KiB).
   * - NUM_RD
     - 16
     - Read entries. A read entry index is the tag of an RD_ONCE request.
   * - NUM_BURST
     - 64
     - Write bursts outstanding (accepted and B not yet returned).
   * - CQ_DEPTH
     - 32
     - Commit queue entries.
   * - OLD_SLOT_RESERVE
     - 16
     - Free slots that W data leaves for old data. Reads leave two more.
   * - AGE_LIMIT
     - 32
     - Cycles after which a waiting buffer read for R takes priority.
   * - NUM_WIN
     - 8
     - Stash steering windows.

A line is 64 bytes at a 64-byte aligned address. Its line address is bits [63:6] of the byte
address (58 bits), and every address on the host port is a line address. The AXI data bus is
64 bytes wide, so byte lane i of a beat is byte i of the line that holds the beat's address.

A cycle is the clock period that starts at a rising edge of i_clk. A transfer takes place in
the cycle at whose end valid and ready are both high, and that cycle is its handshake cycle.
Cycle t+n is n cycles after cycle t.

Three events mark the progress of a write line. It commits when it takes its place in the
order of its chain, which puts it into the commit queue and passes the ordering token on. It
is posted when the home accepts its write-data message. Its tracker is released when it is
posted and no chain still refers to it. A read that copies the line from the buffer holds the
line's slot, not its tracker.

Clock and reset
===============

The block has one clock, i_clk, with a target of 425 MHz, and one synchronous active-low
reset, i_rst_n, for the whole block, APB included. There is no other clock or reset domain.

A reset cycle is a cycle that starts at a rising edge at which i_rst_n is low. Every control
register takes its reset value at that edge, so one reset cycle is enough and any number of
them leaves the same state. The first cycle after reset is the cycle that starts at the first
rising edge at which i_rst_n is high again.

.. list-table:: Port state in reset and in the first cycle after reset
   :header-rows: 1
   :widths: 34 22 44

   * - Port
     - In a reset cycle
     - From the first cycle after reset
   * - o_awready, o_arready
     - low
     - high, so AW and AR are accepted in the first cycle
   * - o_wready
     - low
     - low until a beat's AW has been accepted and its line has a tracker
   * - o_bvalid, o_rvalid
     - low
     - low until a B or R beat is ready
   * - o_pready
     - low
     - high, so an APB access completes in the first cycle
   * - o_pslverr, o_irq
     - low
     - low until set by an access or an interrupt
   * - o_hp_active
     - low
     - high
   * - o_hp_snp_ready, o_hp_rsp_ready, o_hp_rd_ready
     - low
     - high, so snoops, responses and read data are accepted in the first cycle
   * - o_hp_req_valid, o_hp_wd_valid, o_hp_sr_valid
     - low
     - low until a message is ready

Reset drops every transaction in flight without a reply:

* A write burst whose B has not been handshaken gets no B. Lines of it that were posted
  before reset stay written at the home, and the rest are lost.
* A read whose last R beat has not been handshaken gets no further R beat.
* A snoop that was accepted and not answered gets no response.
* Requests and grants in flight are forgotten. The bridge holds no line after reset.
* Registers return to their reset values and every counter to 0.

A transfer into the bridge whose handshake is sampled at a rising edge at which i_rst_n is
low is discarded. A transfer out of the bridge sampled at that edge counts as taken by its
receiver.

The device must be reset with the bridge, or abandon every transaction it started before
the reset. After reset it starts with new bursts, and it presents no W beat of a burst whose
AW was accepted before the reset. The home follows the rules for o_hp_active given under
Host port.

Device port
===========

The device port is an AXI4 slave. It has no exclusive access monitor and no error response
other than SLVERR for poison.

.. list-table:: AXI4 signals
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - i_awvalid, o_awready
     - in, out
     - 1
     - AW handshake
   * - i_awid
     - in
     - 6
     - write ID
   * - i_awaddr
     - in
     - 64
     - byte address of the first beat
   * - i_awlen
     - in
     - 8
     - beats minus one, up to 256 beats
   * - i_awsize
     - in
     - 3
     - bytes per beat, 1 to 64 (0 to 6)
   * - i_awburst
     - in
     - 2
     - FIXED (0), INCR (1) or WRAP (2)
   * - i_awlock, i_awcache, i_awprot, i_awqos, i_awregion
     - in
     - 1, 4, 3, 4, 4
     - ignored
   * - i_awuser
     - in
     - 8
     - [0] stash enable, [6:1] target core, [7] relaxed ordering
   * - i_wvalid, o_wready
     - in, out
     - 1
     - W handshake
   * - i_wdata
     - in
     - 512
     - write data, lane i is byte i of the beat's line
   * - i_wstrb
     - in
     - 64
     - byte strobes
   * - i_wlast
     - in
     - 1
     - last beat of the burst
   * - i_wuser
     - in
     - 1
     - poison of this beat
   * - o_bvalid, i_bready
     - out, in
     - 1
     - B handshake
   * - o_bid
     - out
     - 6
     - AWID of the burst
   * - o_bresp
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - i_arvalid, o_arready
     - in, out
     - 1
     - AR handshake
   * - i_arid, i_araddr, i_arlen, i_arsize, i_arburst
     - in
     - 6, 64, 8, 3, 2
     - as for AW
   * - i_arlock, i_arcache, i_arprot, i_arqos, i_arregion
     - in
     - 1, 4, 3, 4, 4
     - ignored
   * - o_rvalid, i_rready
     - out, in
     - 1
     - R handshake
   * - o_rid
     - out
     - 6
     - ARID of the burst
   * - o_rdata
     - out
     - 512
     - the whole line of the beat's address
   * - o_rresp
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - o_rlast
     - out
     - 1
     - last beat of the burst

Bursts and lines
----------------

INCR, WRAP and FIXED bursts are accepted at every AxSIZE from 1 to 64 bytes and at every
address alignment, with the lengths that AXI4 allows for each type and up to 256 beats for
INCR. An INCR burst that crosses a 4 KiB boundary is accepted and continues at the next
address. Beat addresses otherwise follow AXI4. AxSIZE above 64 bytes and WRAP bursts that
AXI4 forbids are not supported.

A burst is split into segments. A segment is a run of consecutive beats on one line, so
every beat of a FIXED burst falls in one segment, and a narrow WRAP burst that returns to its
first line gives that line a second segment. Segments are taken in AW handshake order and,
within a burst, in beat order. Every segment of a write takes its own tracker and is written
to the home as its own write-data message. A segment is covered when the byte lanes of its
beats, by address, include all 64 bytes of the line.

The beats of one segment are merged in beat order, so a byte that two beats of a segment
write takes the later beat's value. The bridge writes exactly the bytes whose strobe is set.
Strobes outside the byte lanes of a beat must be low, as AXI4 requires.

W beats follow AW order, as AXI4 requires. o_wready does not depend on WVALID. A W beat is
taken only after its burst's AW has been accepted and the beat's segment has a tracker, so
o_wready is low while no such segment is waiting for data. The first beat of a segment can be
taken in the cycle after the segment's tracker is allocated. o_wready can also be low for the
first beat of a segment while the buffer has OLD_SLOT_RESERVE or fewer free slots, and for
the last beat of a segment while the segment before it waits for the buffer's write port
(Where requests meet, Buffer write port). Every segment is presented to the write port in the
cycle after its last beat.

AWUSER and WUSER
----------------

AWUSER applies to every line of its burst.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bits
     - Meaning
   * - AWUSER[0]
     - Stash enable. The burst's lines are stashed to the core in AWUSER[6:1] when CTRL.STASH_EN
       is set.
   * - AWUSER[6:1]
     - Target core of the stash.
   * - AWUSER[7]
     - Relaxed ordering. The burst's lines may be written ahead of earlier lines of their ID.
   * - WUSER[0]
     - Poison of the beat. It poisons the beat's line only.

A line is stashed (sent as WR_STASH) when all of these hold:

* CTRL.STASH_EN is set.
* AWUSER[0] is set, with the target core from AWUSER[6:1], or AWUSER[0] is clear and the
  line address falls in an enabled stash window, with the target core from that window. When
  several windows match, the lowest-numbered one gives the core.
* The line is written whole, that is its strobes are all set or it is merged with the line's
  old data, and it is not written with byte enables only.
* The line is not poisoned.

Every other line is sent as WB. The stash decision uses CTRL and the windows as they are when
the line is split from its burst. A change made by APB applies to every burst whose AW
handshake comes after the APB access. Either setting may apply to the lines of a burst whose
AW was handshaken before the access and whose last line had not been split when it was made,
including a burst still queued behind one being split.

Write order and B
-----------------

Every AXI ID with write bursts outstanding is mapped to one of NCHAIN ordering chains. A
burst whose ID has no burst outstanding takes a free chain. An AW whose ID needs a chain
waits, with o_awready low, while all NCHAIN chains are in use. A chain is freed when its ID
has no burst outstanding. A burst is outstanding from its AW handshake to its B handshake.
AW also waits while NUM_BURST bursts are outstanding, and while two accepted bursts wait to
be split behind the one being split, so that a long burst can hold AW for up to one cycle per
line, and one more for an INCR burst whose first line is the last before a 256 KiB boundary
and which goes on past it (such a burst crosses a 4 KiB boundary, which AXI4 does not allow).
The AW channel is served in order, so an AW that waits holds every later AW, and the W beats
of a waiting burst are held with it.

B is returned for a burst after every line of the burst has posted, no earlier than the cycle
after the last of those write-data handshakes. B responses of one ID are returned in AW
order. B responses of different IDs are in any order. BRESP is SLVERR when a W beat of the
burst carried poison and OKAY otherwise.

Reads and R
-----------

A read waits until every write burst accepted earlier on its ID has committed. An AW and an
AR with the same ID handshaken in one cycle count as AW first, so the read waits for that
write. A read does not wait for writes on other IDs, nor for an AW on its ID that is handshaken
after the AR.

A read is then split into lines, one for every run of consecutive beats on one line, in beat
order. Each line is served in one of three ways, chosen by the oldest tracker of the line that
is still active:

* The tracker is committed, not posted, and all 64 bytes of its line were written by the
  device. The line is copied from the buffer.
* The tracker is committed and not posted, and the device wrote only part of its line (a line
  merged with old data included). The read waits until the line posts and then sends RD_ONCE.
* In every other case the read sends RD_ONCE.

A line that sends RD_ONCE holds a read slot, a buffer slot for its RD_DATA, from before its
request until its data has been read out of the buffer for R, which follows AR order and can
wait on RREADY. A write line holds a slot from the first W beat of its segment until its
tracker is released or, when reads copy the line, until the last of those copies has been
read out for R, whichever comes later. A line that requests OWN_D holds a second slot for its
old data from that request until the release. A read line becomes ready to send when it is found to
need RD_ONCE, which for a line that waited for a partial line is after that line's post.
Ready read lines that hold no read slot take slots in the order in which they became ready,
so the n-th of them can take one while more than OLD_SLOT_RESERVE + 1 + n of the NUM_SLOT
slots are free and fewer than NUM_RD + 1 - n read slots are held.

A read line holds one of NUM_RD read entries from its split until its data has been read out
of the buffer for R, whether it is copied or sent as RD_ONCE, so at most NUM_RD read lines are
in flight to the home at once. R beats are returned in AR
order across all IDs, one R burst at a time. An R burst has one beat for every AR beat, with
RID equal to ARID and RLAST on its last beat. Every beat carries the whole line of its address
on o_rdata. RRESP is SLVERR on every beat of a poisoned line and OKAY otherwise. A line is
poisoned when its RD_DATA carried poison, or when it was copied from the buffer from a write
that is written with poison.

Ignored attributes
------------------

AxLOCK = 1 is treated as a normal access and answered OKAY, so an exclusive access always
fails, as AXI4 allows for a slave without exclusive support. AxCACHE, AxPROT, AxQOS,
AxREGION and PPROT are ignored.

Host port
=========

The host port connects the bridge to the home node. It has six channels. Each has a valid
and a ready, and a message is transferred in the cycle in which both are high.

.. list-table:: Host port channels
   :header-rows: 1
   :widths: 18 10 72

   * - Channel
     - Dir
     - Messages
   * - request
     - out
     - OWN, OWN_D, RD_ONCE
   * - write data
     - out
     - WB, WR_STASH
   * - snoop
     - in
     - SNP
   * - snoop response
     - out
     - MISS, INV, INV_DATA, WB_PEND
   * - response
     - in
     - GRANT
   * - read data
     - in
     - GRANT_D, RD_DATA

.. list-table:: Host port signals
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - Width
     - Meaning
   * - o_hp_active
     - out
     - 1
     - low in reset, high otherwise
   * - o_hp_req_valid, i_hp_req_ready
     - out, in
     - 1
     - request handshake
   * - o_hp_req_op
     - out
     - 2
     - OWN (0), OWN_D (1), RD_ONCE (2)
   * - o_hp_req_tag
     - out
     - 7
     - tracker index for OWN and OWN_D, read entry for RD_ONCE
   * - o_hp_req_addr
     - out
     - 58
     - line address
   * - o_hp_wd_valid, i_hp_wd_ready
     - out, in
     - 1
     - write-data handshake
   * - o_hp_wd_op
     - out
     - 1
     - WB (0), WR_STASH (1)
   * - o_hp_wd_tag
     - out
     - 7
     - tracker index
   * - o_hp_wd_addr
     - out
     - 58
     - line address
   * - o_hp_wd_be
     - out
     - 64
     - byte enables, all ones for WR_STASH
   * - o_hp_wd_core
     - out
     - 6
     - target core for WR_STASH, ignored by the home for WB
   * - o_hp_wd_poison
     - out
     - 1
     - the line is poisoned
   * - o_hp_wd_data
     - out
     - 512
     - line data, byte i of the line in bits [8i+7:8i]
   * - i_hp_snp_valid, o_hp_snp_ready
     - in, out
     - 1
     - snoop handshake
   * - i_hp_snp_tag
     - in
     - 8
     - snoop tag, returned in the response
   * - i_hp_snp_addr
     - in
     - 58
     - line address
   * - o_hp_sr_valid, i_hp_sr_ready
     - out, in
     - 1
     - snoop response handshake
   * - o_hp_sr_op
     - out
     - 2
     - MISS (0), INV (1), INV_DATA (2), WB_PEND (3)
   * - o_hp_sr_tag
     - out
     - 8
     - tag of the snoop
   * - o_hp_sr_poison
     - out
     - 1
     - poison of the data, INV_DATA only
   * - o_hp_sr_data
     - out
     - 512
     - old line data, INV_DATA only
   * - i_hp_rsp_valid, o_hp_rsp_ready
     - in, out
     - 1
     - response handshake
   * - i_hp_rsp_tag
     - in
     - 7
     - tag of the OWN request
   * - i_hp_rd_valid, o_hp_rd_ready
     - in, out
     - 1
     - read-data handshake
   * - i_hp_rd_op
     - in
     - 1
     - GRANT_D (0), RD_DATA (1)
   * - i_hp_rd_tag
     - in
     - 7
     - tag of the OWN_D or RD_ONCE request
   * - i_hp_rd_poison
     - in
     - 1
     - the line is poisoned
   * - i_hp_rd_data
     - in
     - 512
     - line data

Handshakes
----------

Both sides keep these rules on every channel:

* Valid never depends on ready of the same channel.
* Once valid is high, it stays high and the payload stays unchanged until the handshake.
* A field that the table marks as used only by some messages carries no meaning in the
  others.

The bridge holds o_hp_rsp_ready and o_hp_rd_ready high in every cycle outside reset. It can
do so because it reserves a place for every GRANT and a buffer slot for every GRANT_D and
RD_DATA before it sends the request. o_hp_snp_ready follows the rule under Snoops.

Messages
--------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Message
     - Channel
     - Meaning
   * - OWN
     - request
     - Ownership of the line without data. Answered by GRANT.
   * - OWN_D
     - request
     - Ownership of the line with its current data. Answered by GRANT_D.
   * - RD_ONCE
     - request
     - The current data of the line without ownership. Answered by RD_DATA.
   * - WB
     - write data
     - Write of the bytes enabled by o_hp_wd_be. It ends the bridge's ownership of the line.
   * - WR_STASH
     - write data
     - Write of the whole line, also placed in the L2 of core o_hp_wd_core. It ends the
       bridge's ownership of the line.
   * - SNP
     - snoop
     - Invalidating snoop. The bridge gives up ownership of the line if it holds it.
   * - MISS
     - snoop response
     - The bridge does not hold the line.
   * - INV
     - snoop response
     - The bridge held the line and returns ownership without data.
   * - INV_DATA
     - snoop response
     - The bridge held the line and returns ownership with the line's old data, as it came
       with GRANT_D.
   * - WB_PEND
     - snoop response
     - The bridge has committed a write of the line. Ownership leaves with that write, which
       the home accepts before or after this response.
   * - GRANT
     - response
     - Ownership granted for the OWN with this tag.
   * - GRANT_D
     - read data
     - Ownership granted for the OWN_D with this tag, with the line's data and poison.
   * - RD_DATA
     - read data
     - Data and poison of the line for the RD_ONCE with this tag.

A write-data message is posted at its handshake. There is no write completion message.

Requests
--------

The bridge sends requests under these rules:

* A write line whose segment is covered requests OWN as soon as its tracker is allocated and
  any earlier tracker of the same line has been released. When its segment has already been
  written with strobe holes by the time the request is sent (the request channel was held
  off, for example) and it has never lost ownership, it requests OWN_D as a line that is not
  covered does, and no upgrade follows. A line that is not covered requests OWN_D once its segment has been written into
  the buffer, which is in the cycle after its last W beat unless inbound data takes the
  buffer's write port or the segment waits for the pacing of partial segments (Where requests
  meet, Buffer write port), and must first reserve an old-data slot.
  Waiting for the data means that every old-data slot is held by a line that can finish
  without more W.
* A covered line whose strobes turn out to leave holes, that holds ownership, has never lost
  it and is not committed, sends OWN_D while it holds the line (an upgrade). The home answers
  it with GRANT_D. A covered line whose segment is written with strobe holes after it has
  lost ownership neither upgrades nor requests OWN_D. It requests OWN and is written as WB
  with byte enables.
* A line that needs old data but cannot reserve an old-data slot while it is its chain's head
  requests OWN instead, or gives up its upgrade if it already holds the line. It is then
  written as WB with byte enables.
* For every line address at most one tracker has an OWN or OWN_D outstanding or holds
  ownership. The one exception is an upgrade, where the tracker that holds the line also has
  its OWN_D outstanding.
* A tracker that lost ownership to a snoop sends its next request only after the handshake of
  its INV or INV_DATA response, in a later cycle. The one exception is an upgrade OWN_D
  presented no later than the snoop's decision cycle, which is that next request. An upgrade
  that would first be presented after the decision cycle is not sent.
* A read line sends RD_ONCE under the rules of Reads and R. An RD_ONCE may be outstanding for a
  line that a tracker holds or requests.
* Requests are issued fairly. While a tracker or read line waits to issue a request, every
  other tracker and read entry issues at most one request. A request is issued in the first
  cycle in which it is presented. A tracker waits from the first cycle in which the rules
  above let it request. A read line waits from the first cycle in which it holds a read slot
  or can take one under the rules of Reads and R. A read line that can take no read slot
  does not wait in this sense, and trackers go on issuing, so that write requests never
  depend on R beats.

The device may hold R beats off until it has the B of every write burst that it has issued.
No B waits for an R beat.

An OWN or OWN_D is outstanding from its handshake to the handshake of its GRANT or GRANT_D,
and an RD_ONCE from its handshake to the handshake of its RD_DATA.

Starvation
----------

A tracker that has lost ownership twice is starved. From then on:

* It requests only while it is its chain's head and its segment is written, and it always
  requests OWN.
* It is written as WB with its byte enables unless its strobes are all set.
* At most one starved request per chain is outstanding, and each has a commit-queue entry
  reserved for it.
* It commits in the cycle after its GRANT's handshake, and no snoop can stop that commit. A
  snoop of the line handshaken in the GRANT's cycle or in the cycle after is answered
  WB_PEND.

Because only a line that has never lost ownership upgrades, a second loss never falls during
an upgrade. A first loss during an upgrade leaves the upgrade's OWN_D as the re-request, and
the line commits from its GRANT_D as a line that is not starved. The request that follows a
second loss is always the starved OWN above.

Snoops
------

A snoop is looked up against the line's oldest active tracker, the one that is not waiting for
an earlier tracker of the same line. It is answered from the tracker's state in the cycle after
the snoop's handshake (the decision cycle). A GRANT or GRANT_D taken in the snoop's handshake
cycle applies first. The first row of the table that applies gives the answer.

.. list-table:: Snoop rules, by state in the decision cycle
   :header-rows: 1
   :widths: 46 14 40

   * - Tracker state
     - Answer
     - Tracker afterwards
   * - No tracker, or ownership not held, or posted
     - MISS
     - unchanged
   * - A starved line in the cycle after its GRANT's handshake, which commits in this cycle
     - WB_PEND
     - unchanged, the write follows
   * - Holds ownership, not committed, holds no old data (it was granted with GRANT, or an
       upgrade is outstanding)
     - INV
     - loses ownership
   * - Holds ownership, not committed, holds old data from GRANT_D
     - INV_DATA
     - loses ownership
   * - Committed and not posted
     - WB_PEND
     - unchanged, the write follows

INV_DATA carries the data and poison of the tracker's last GRANT_D. A tracker that loses
ownership discards the old data it holds and re-requests. If it lost during an upgrade, its
outstanding OWN_D serves as the re-request.

The response to a snoop handshaken in cycle t is presented (o_hp_sr_valid high) in cycle
t+3 when the previous response was handshaken by cycle t+2, which is what a free response
channel means here. Otherwise it is presented in the cycle after the previous response's
handshake. Responses follow the order of the snoops. The timing is the same for every
answer and depends on no channel other than the snoop response channel.

o_hp_snp_ready is a credit of four snoops. Outside reset it is low exactly while four snoops
have been handshaken whose responses have not, so it stays high while the home accepts every
response in the cycle it is presented.

Home obligations
----------------

The home and the caches behind it are models in the testbench. The home must keep these
rules, and the bridge's correctness depends on them:

* Every grant is clean. Before it presents GRANT or GRANT_D, the home makes memory hold the
  line's current value.
* The grant of a request that the home accepted is presented no later than any snoop of the
  same line that the home presents afterwards. A grant and a snoop of the same line presented
  in one cycle take effect grant first.
* A request of the bridge that the home accepts while a snoop of the bridge on the same line
  is open (presented and its response not yet handled) waits until that response is handled.
  The response may pass the waiting request.
* Apart from that rule, the home handles the bridge's messages for one line in the order it
  accepts them across the request, write-data and snoop-response channels.
* A WB_PEND is completed by the bridge's write of the line, whether the home accepts the write
  before or after the WB_PEND.
* An OWN_D from the line's current owner is answered with GRANT_D carrying memory's value,
  without snooping anyone. Memory is current because every grant is clean.
* An RD_ONCE is handled like any other read. If the bridge holds the line, the home snoops
  the bridge.
* The home accepts snoop responses and write data within a bounded time that never depends
  on the request channel.
* Every request of the bridge is granted or answered within a bounded time, and no earlier
  than the cycle after the request's handshake.

While o_hp_active is low, the home completes the bridge's writes that it has already
accepted, drops every other transaction in flight with the bridge, clears the bridge from its
directory and stops waiting for any WB_PEND write. A message that it presented and the
bridge did not accept is withdrawn. When o_hp_active rises, the bridge holds no line and has
no request outstanding.

Writes
------

A line is sent on the write-data channel after it commits, in commit order. Its message is
one of these:

.. list-table::
   :header-rows: 1
   :widths: 34 14 18 34

   * - Line
     - Message
     - o_hp_wd_be
     - Data
   * - whole line, stashed and not poisoned
     - WR_STASH
     - all ones
     - the whole line
   * - whole line, not stashed or poisoned
     - WB
     - all ones
     - the whole line
   * - written with byte enables only
     - WB
     - the strobe mask
     - the written bytes

A whole line has all 64 strobes set, or is merged with the GRANT_D data, in which case the
bytes that the device did not write carry the old data. o_hp_wd_poison is the OR of the
poison of the line's W beats and, for a merged line, the poison of the GRANT_D that it was
merged with. The byte enables of a WB with byte enables can be any mask, all zeros
included.

Commit bound under a hammering agent
------------------------------------

An agent that takes the line back from the bridge whenever the bridge holds it cannot hold
back a write for longer than three ownership rounds. A line that is not starved can lose
twice, and then its starved request commits it in the cycle after its grant.

The bound counts from the first cycle t0 in which the line's tracker is its chain's head, its
segment is written into the buffer, and no earlier tracker of the same line is left. It ends
at the line's commit, which comes no later than t0 + T with

.. math::

   T = 3\,(L + Q) + 2\,H + W_s + 13

.. list-table:: Terms of the commit bound
   :header-rows: 1
   :widths: 8 52 16 24

   * - Term
     - Meaning
     - Alone
     - Worst case at 128 trackers, 16 chains
   * - L
     - cycles from a request's handshake to its grant's handshake
     - set by the home
     - set by the home
   * - Q
     - cycles the tracker's request waits behind other requests
     - 0
     - NTRK + NUM_RD - 1 = 143
   * - H
     - cycles from a grant's handshake to the commit it allows when no snoop comes
     - 3
     - 3 + 2 (2 (NCHAIN - 1) + 1) = 65
   * - W_s
     - cycles the starved request waits for its reserved commit-queue entry
     - 0
     - 2 CQ_DEPTH = 64

The bound assumes these figures of the bridge, which the design must meet:

* A tracker that may request, with no other request waiting, has its request presented no
  later than 2 cycles after the first cycle in which it may request, and a newly allocated
  tracker no later than 4 cycles after its allocation.
* A ready head with no other line competing for the commit commits no later than 3 cycles
  after the handshake of its grant.
* Commit selection passes over a ready head at most once for every other chain, plus at most
  one starved commit of every other chain. A pick of another chain whose head a snoop blocks
  in that cycle counts as that chain's pass and costs one cycle.

It rests on these assumptions about the home and the agent:

* The home grants every request of the bridge within L cycles of its handshake. L includes
  the time the home takes to get the line back from the agent, so the agent must return
  ownership within the home's bounded time.
* The home accepts requests, write data and snoop responses in the cycle they are presented,
  and the snoop response channel is free when the line is snooped. Every cycle that it holds
  one of them off adds one cycle to T.
* The agent may take the line at any time from the grant's handshake cycle on.
* For the worst-case H and W_s, the commit queue frees an entry at least every 2 cycles,
  because a merged line takes two buffer reads. Every cycle in which a snoop or an aged R read
  takes the buffer's read port adds one cycle to T.

A lost round runs from the first cycle in which the tracker may request to the first cycle in
which it may request again. It takes at most 2 + Q cycles to the request's handshake, at most
L to the grant and at most H to the cycle in which the line would commit. The snoop must be
handshaken at least one cycle before that. The decision follows in the next cycle, the answer
is presented and accepted 3 cycles after the snoop, and the tracker may request again in the
cycle after that. A lost round therefore lasts at most L + Q + H + 5 cycles. The starved round
takes at most W_s, then 2 + Q, then L cycles, and commits in the cycle after the grant, so it
lasts at most L + Q + W_s + 3 cycles. An upgrade, or a round that started before t0, takes the place of one
of the three rounds and does not add one.

At L = 80 the bound is 259 cycles for a full or a merged line when nothing competes, and 876
cycles in the worst case. The harness checks every write against the worst-case figure. A
line's write-data message follows its commit within 2 CQ_DEPTH + 1 cycles while the home
accepts write data every cycle, plus one cycle for every snoop and every aged R read that
takes the buffer's read port in that time. A later line of the same chain starts
its own count when it becomes the head.

Ordering and invariants
=======================

Each chain keeps its lines in allocation order, which is AW handshake order and, within a
burst, beat order. One token per chain is held by the oldest line of the chain that has not
committed (the head). A strict line commits only while it holds the token, and its commit
passes the token on. A relaxed line (AWUSER[7] set) may commit without the token. Once it has
committed, the token passes over it. A strict line therefore still waits for every earlier line
of its chain, relaxed ones included. Lines reach the write-data channel in commit order
through a single commit queue.

The bridge keeps three invariants. Each is stated as a rule that the testbench can check at
the ports.

1. Order. A strict line is seen at the home at the handshake of its write-data message.
   Every earlier line written on the same AXI ID (an earlier segment of the same burst, or a
   segment of a burst whose AW was handshaken earlier) must have been posted in an earlier
   cycle. Relaxed lines are not bound by this rule for the lines before them.

2. Ownership. A line has at most one owner among the bridge and the agents, which the home
   model checks. The bridge holds a line from the handshake of its GRANT or GRANT_D until the
   decision of a snoop that it answers INV or INV_DATA, or until the handshake of the line's
   write-data message. The bridge presents WB or WR_STASH for a line only while it holds the
   line or after it has answered WB_PEND for it, and INV_DATA only while it holds the line.
   Together with the rule of one tracker per line under Requests, the bridge never supplies
   data for a line it does not hold.

3. Every accepted byte is written exactly once. A byte is accepted when a W beat is
   handshaken with the byte's strobe set, in a burst whose B is returned OKAY or SLVERR. Bytes
   of one segment written by several beats count as one byte with the value of the last beat.
   Every accepted byte reaches the home in exactly one posted write-data message, and no
   byte that the device did not write is changed (a merged line carries memory's own value in
   those bytes). Bytes of bursts that reset drops are written at most once.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two segments of one line in one chain
     - The later segment's tracker waits until the earlier one is released. Both are written,
       in allocation order, so the later bytes win.
   * - Two segments of one line in two chains
     - As above. The tracker allocated later waits for the earlier one's release, and the
       home sees the writes in allocation order. The two chains' other lines are order free
       between the chains.
   * - Back-to-back bursts that share a line (allocated in consecutive cycles)
     - The second tracker links to the first, as for any two segments of one line.
   * - Read and write to one line on the same ID
     - A write whose AW is handshaken before the AR, or in the same cycle, commits before the
       read looks the line up, so the read returns its bytes. A write whose AW follows the AR
       is order free with the read.
   * - Read and write to one line on different IDs
     - Order free. Each read line returns the line either with or without the write's bytes,
       never a mix. If the bridge holds the line uncommitted, the home snoops it and the write
       re-requests.
   * - Read on an ID to a line that an earlier write on the ID committed and has not posted
     - Copied from the buffer if the tracker holds the whole line. Otherwise the read waits
       until the line posts and then sends RD_ONCE, so it never passes the bridge's own write.
   * - Bridge request accepted by the home while a snoop of the bridge on the same line is
       open
     - The request waits at the home until the snoop's answer is handled.
   * - AW and AR on one ID in one cycle
     - The AW counts as earlier, and the read waits for that write to commit.
   * - Snoop and grant of the same line in one cycle
     - The grant applies first. The snoop answers INV, or INV_DATA with the GRANT_D data. If
       the grant is a starved line's GRANT, the line commits in the snoop's decision cycle
       and the snoop answers WB_PEND.
   * - Snoop handshaken in the cycle after a starved line's GRANT
     - WB_PEND. The line commits in that cycle.
   * - Snoop handshaken in the cycle the line commits
     - WB_PEND. A commit that would fall in the snoop's decision cycle is blocked, and the
       snoop answers INV or INV_DATA. The one exception is a starved line in the cycle after
       its GRANT, which commits and makes the snoop answer WB_PEND.
   * - Snoop to a committed, unposted line
     - WB_PEND. The write may reach the home before or after the response.
   * - Snoop to a line that posted before the decision cycle
     - MISS.
   * - Snoop during an upgrade
     - INV. The outstanding OWN_D serves as the re-request. An upgrade presented no later
       than the snoop's decision cycle is that outstanding OWN_D, and one not presented by
       then is not sent. Only a line that has never lost ownership upgrades, so this is the
       line's first loss.
   * - Snoops while the response channel is held off
     - Queued in order until o_hp_snp_ready falls. None is lost or reordered.
   * - Read copying a committed line from the buffer, and a snoop of the line
     - The snoop answers WB_PEND. The read delays neither the line's post nor its tracker's
       release. It holds the line's slot until the copy is read out.
   * - Read copying a committed line from the buffer, and a later write of the line
     - The later write's tracker waits for the earlier tracker's release, which does not wait
       for the read, so the later write never waits on R. The read returns the earlier
       write's bytes.
   * - Two starved lines
     - One starved request per chain may be outstanding, so starved lines of different chains
       request in parallel. Two starved lines of one address are ordered as two segments of
       one line.
   * - Several trackers and reads ready to request
     - One request per cycle, issued fairly.
   * - Several lines ready to commit
     - One commit per cycle. A starved line in the cycle after its grant goes first. Strict
       heads are chosen fairly among chains. A relaxed line that is not its chain's head
       commits only in a cycle in which no chain's head is picked. Between a cut-through and
       another ready head the order is free.
   * - Buffer write port
     - Inbound data first, then W segments. A W segment waits while the port is taken. A
       partial segment, one whose strobes leave holes, also waits while the pace count is
       above 16. The count rises by two in the cycle in which a partial
       segment is written and falls by one in every cycle in which it is above zero, so a
       run of more than 16 partial segments is written in every second cycle.
   * - Buffer read port
     - Snoop data first, then an aged R read, then the commit queue, then R. A merged line
       takes two reads of the commit queue, which need not be in consecutive cycles.
   * - GRANT and GRANT_D for different tags in one cycle
     - Both are taken.
   * - Two write bursts on different IDs
     - Order free, except for lines that they share, which follow allocation order.
   * - Reset while the bridge holds ownership
     - The bridge drops the line and every uncommitted or unposted write. The home completes
       the writes it accepted and clears the bridge from its directory while o_hp_active is
       low. The bursts of dropped lines get no B.

Performance
===========

The line rate is the number of posted lines per cycle at the write-data channel, taken over a
run from the handshake of its first AW to the handshake of its last write-data message. The
targets are measured over 100,000 lines of aligned bursts of 4 to 16 lines on 16 IDs with a
home latency L of 80 cycles:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Line rate, at least
   * - no competing snoops
     - 0.93 lines per cycle
   * - 5% of lines snooped
     - 0.80 lines per cycle

A line holds its tracker for about L + 13 cycles, so by Little's law the trackers needed are
the rate times (L + 13). The second and third columns below are computed from that formula.
The last column is the line rate measured by ``make -C dv/tb sweep``, which runs t_line_rate
(seed 1) over 20,000 lines of aligned 4 to 16 line bursts on 16 IDs with no snoops at each
home latency.

.. list-table:: Trackers needed at 0.93 lines per cycle (computed) and the measured line rate
   :header-rows: 1
   :widths: 16 22 32 30

   * - Home latency L
     - Trackers needed
     - Rate that 128 trackers carry
     - Measured line rate (make -C dv/tb sweep)
   * - 20
     - 31
     - 1.00 (one line per cycle)
     - 0.998
   * - 40
     - 50
     - 1.00
     - 0.997
   * - 80
     - 87
     - 1.00
     - 0.995
   * - 120
     - 124
     - 0.96
     - 0.935
   * - 160
     - 161
     - 0.74
     - 0.723

.. list-table:: Snoop answer latency, from the snoop's handshake to o_hp_sr_valid
   :header-rows: 1
   :widths: 40 30 30

   * - Answer
     - Required
     - Specified
   * - MISS
     - 3 cycles
     - 3 cycles
   * - INV, INV_DATA, WB_PEND
     - 5 cycles
     - 3 cycles

A line cuts through when, as its segment is written into the buffer after its last W beat, it
is its chain's head, holds ownership, has all 64 strobes set, finds the commit queue and the
write-data output empty, and no snoop blocks it. It then commits in that cycle, and its
write-data message (WR_STASH for a stashed line) is presented no later than 4 cycles after
the handshake of the line's last W beat. The testbench can establish these conditions at the
ports when all of the following hold:

* Every earlier line of the chain has posted.
* The line's GRANT was handshaken before its last W beat.
* Every other line granted before its last W beat has posted by then, except later lines of
  the same AXI ID without the relaxed bit.
* No GRANT or GRANT_D of another line, and no RD_DATA, is handshaken in the cycle of its last
  W beat.
* No snoop of the line is handshaken between its grant and its write-data message.

Errors
======

Poison comes from three places:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Source
     - Result
   * - WUSER[0] on a W beat
     - The beat's line is written with poison and never stashed. The burst's B is SLVERR.
   * - i_hp_rd_poison on GRANT_D
     - If the line is merged with that data, it is written with poison and never stashed. B is
       not affected. INV_DATA returns the poison with the data.
   * - i_hp_rd_poison on RD_DATA
     - RRESP is SLVERR on every beat of that line.

The home keeps the
poison of a line under these rules. A WB with poison set poisons the line. A write of all 64
bytes with poison clear clears it. A WB without all 64 byte enables and with poison clear
keeps the line's stored poison.

A GRANT, GRANT_D or RD_DATA whose tag is not waiting for that message is dropped. A GRANT is
waiting only for a tracker with an OWN outstanding, a GRANT_D only for a tracker with an OWN_D
outstanding, and an RD_DATA only for a read entry with an RD_ONCE outstanding. A GRANT,
GRANT_D or RD_DATA handshaken in the cycle of its request's handshake is dropped. A dropped
message changes no tracker or read and writes nothing into the buffer. It sets its cause bit in PERR_STATUS, records its tag in
PERR_STATUS.TAG, sets IRQ_STATUS.PERR and increments the PERR counter. When both channels drop
a message in one cycle, both cause bits are set, the tag of the read-data channel's message is
recorded, and the counter increments by one.

Registers
=========

The registers are on an APB slave with a 12-bit byte address and 32-bit data. APB has no
wait states. o_pready is high in every cycle outside reset, so every access phase completes
in its cycle, with o_prdata and o_pslverr valid in that cycle. PADDR[1:0] is ignored. A write
changes only the byte lanes whose PSTRB bit is set. Reserved bits read 0 and ignore writes.

.. list-table:: APB and interrupt signals
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - Width
     - Use
   * - i_psel, i_penable
     - in
     - 1
     - APB select and enable
   * - i_pwrite
     - in
     - 1
     - write access
   * - i_paddr
     - in
     - 12
     - byte address
   * - i_pwdata
     - in
     - 32
     - write data
   * - i_pstrb
     - in
     - 4
     - write byte strobes
   * - i_pprot
     - in
     - 3
     - ignored
   * - o_pready
     - out
     - 1
     - access complete
   * - o_prdata
     - out
     - 32
     - read data
   * - o_pslverr
     - out
     - 1
     - access error
   * - o_irq
     - out
     - 1
     - interrupt, described below

An access to an offset that is not in the map completes with PSLVERR = 1, reads 0 and changes
nothing. A write to a read-only register is ignored and completes with PSLVERR = 0. Every
other access completes with PSLVERR = 0.

.. list-table:: Register map
   :header-rows: 1
   :widths: 16 18 12 16 38

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x424E5401
     - [31:0] identification
   * - 0x004
     - PARAM0
     - RO
     - 0x10100080
     - [15:0] trackers (NTRK), [23:16] chains (NCHAIN), [31:24] read entries (NUM_RD)
   * - 0x008
     - PARAM1
     - RO
     - 0x08400080
     - [15:0] slots (NUM_SLOT), [23:16] line bytes (64), [31:24] stash windows (NUM_WIN)
   * - 0x010
     - CTRL
     - RW
     - 0x00000001
     - [0] STASH_EN, [1] CNT_CLR
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - [0] PERR, [1] BERR, [2] RERR, [3] POISON, [4] STARVE
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - same bits as IRQ_STATUS
   * - 0x028
     - PERR_STATUS
     - W1C, RO
     - 0x00000000
     - [0] GRANT, [1] GRANT_D, [2] RD_DATA (W1C), [14:8] TAG (RO)
   * - 0x100 + 32w
     - WIN_BASE_LO(w)
     - RW
     - 0x00000000
     - [31:6] base address bits [31:6], [5:0] read 0
   * - 0x104 + 32w
     - WIN_BASE_HI(w)
     - RW
     - 0x00000000
     - [31:0] base address bits [63:32]
   * - 0x108 + 32w
     - WIN_LIMIT_LO(w)
     - RW
     - 0x00000000
     - [31:6] limit address bits [31:6], [5:0] read 0
   * - 0x10C + 32w
     - WIN_LIMIT_HI(w)
     - RW
     - 0x00000000
     - [31:0] limit address bits [63:32]
   * - 0x110 + 32w
     - WIN_CTRL(w)
     - RW
     - 0x00000000
     - [0] EN, [13:8] CORE
   * - 0x200 + 8k
     - CNT_LO(k)
     - RO
     - 0x00000000
     - [31:0] counter k bits [31:0]
   * - 0x204 + 8k
     - CNT_HI(k)
     - RO
     - 0x00000000
     - [31:0] held high word

Windows w run from 0 to NUM_WIN - 1 and counters k from 0 to 11. PARAM0 shows the
parameters of the build, and its reset value above is that of the default size. At NTRK = 4
and NCHAIN = 2 it reads 0x10020004.

CTRL.STASH_EN enables stashing, as described under AWUSER and WUSER. Writing 1 to CTRL.CNT_CLR
clears every counter and the held high word. CNT_CLR reads 0. Whether a counter event in the
cycle of the clear is counted is free.

IRQ_STATUS bits are set by their events and cleared by writing 1. When an event and a write of
1 to its IRQ_STATUS or PERR_STATUS bit fall in one cycle, the bit stays set. A write of 1 in
the cycle after the event may leave it set. o_irq is a register that follows the
OR of IRQ_STATUS AND IRQ_ENABLE one cycle later.

.. list-table:: Interrupt causes
   :header-rows: 1
   :widths: 18 82

   * - Bit
     - Set when
   * - PERR
     - a home message is dropped because its tag is not waiting
   * - BERR
     - a B is returned with SLVERR
   * - RERR
     - a read line is returned with SLVERR
   * - POISON
     - a poisoned line is posted
   * - STARVE
     - a tracker becomes starved

PERR_STATUS bits [2:0] record which message was dropped, and TAG holds the tag of the last
one. Writing 1 to a cause bit clears it. TAG is not cleared.

Window w matches a line when WIN_CTRL(w).EN is set and BASE <= line address <= LIMIT, where
BASE and LIMIT are the window's 64-bit addresses with bits [5:0] dropped, so both bounds are
whole lines and the limit line is included. The match uses the line address of the segment.

Counters are 64 bits wide and count from reset or the last CNT_CLR. A read of CNT_LO(k)
returns bits [31:0] of counter k and, in the same cycle, copies bits [63:32] into a single
held word shared by all counters. A read of any CNT_HI returns the held word. Software reads
CNT_LO(k) and then CNT_HI(k) with no other CNT_LO read between. A counter includes an event
from the second cycle after the event's cycle, so counts are exact once the bridge has been
idle for two cycles.

.. list-table:: Counters
   :header-rows: 1
   :widths: 8 16 76

   * - k
     - Name
     - Counts
   * - 0
     - COMMIT
     - committed lines
   * - 1
     - STASH
     - lines posted as WR_STASH
   * - 2
     - BERR
     - B responses with SLVERR
   * - 3
     - RERR
     - read lines answered with SLVERR
   * - 4
     - POISON
     - posted lines with poison set
   * - 5
     - SNOOP
     - snoops accepted
   * - 6
     - SNP_HIT
     - snoops answered INV, INV_DATA or WB_PEND
   * - 7
     - LOSS
     - snoops answered INV or INV_DATA (ownership lost)
   * - 8
     - STARVE
     - trackers that became starved
   * - 9
     - RD_HOME
     - read lines sent to the home as RD_ONCE
   * - 10
     - RD_BUF
     - read lines copied from the buffer
   * - 11
     - PERR
     - cycles in which a home message was dropped
