=====================================
Benitoite feed handler design review
=====================================

The feed handler's architecture was checked against the requirements by working concrete
cases through it (events that meet on one channel, full queues and buffers, losses on both
lines, records stalled) and by recomputing its budgets. Rows FR1 to FR7 are faults shown with
a failing case. Rows FN1 to FN4 are smaller points taken into the architecture from the same
check, each given here with the case it guards against. Every fix is part of the design and of
the Benitoite feed handler interface.

Rows FR8 to FR10 come from the same kind of check, made later on the RTL, and changed the
design. Rows FR11 to FR16 come from a check of the documents after that change, worked from
their rules alone. The last column names the covering tests and what was run of them on the RTL as it
now stands. Harness tests (t\_ names) run in make test from the harness's default list, in
Verilator and in the second simulator, and unit testbenches (unit/ names) in both
simulators on seeds 1 to 3. The protocol and pipeline models are run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 33 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - FR1
     - Records are stalled for 10,000 cycles while both lines send one-message frames. The
       record queue fills and stops the sequencer, and each line's arrival FIFO is full after
       8 more frames. The next frame is written into cells, but its arrival event has no
       room, so its cells are never freed and it is never counted. With records ready half the
       time the same state is reached more slowly.
     - serious
     - An arrival slot is reserved at admission together with the cells, heartbeats
       included. A frame that cannot get one is not admitted, is counted as OVF_CELLS and is
       handled as a loss.
     - t_rec_stall and t_backpressure passed.
   * - FR2
     - Channel 1 is held behind a gap on line A while channel 2 flows on the same line in
       frames of three cells. Once channel 1's held cells fill sub-bank 0, sub-bank 1 still
       has 128 free cells, and a count kept per bank admits the next frame of channel 2. Its
       second cell needs sub-bank 0, so the frame is cut or a held cell is overwritten.
     - serious
     - Free cells are counted per sub-bank. A packet starts on the sub-bank with more free
       cells and is admitted only if ceil(k/2) cells can be reserved there and floor(k/2) in
       the other.
     - t_subbank_full and the buffer unit testbench (unit/feed_buf) passed.
   * - FR3
     - Retransmission is off and E = 100. Line A holds [101,102) and [102,103). Line B
       forwards [100,101) and [101,102), so E = 102, while the channel's re-examination waits
       behind other events. B then holds [103,104). Both lines are past E, and G taken from
       A's stale head is 101, so a gap [102,101) is reported, E goes back to 101 and message
       101 is delivered twice.
     - serious
     - No gap decision (definite gap, hold limit, expiry) is taken while a re-examination of
       the channel is pending. The re-examination first drops heads that end at or below E
       and forwards a head that covers E. An assertion checks G > E at every gap decision.
     - t_fr3 and the sequencer unit testbench (unit/feed_seq, its FR3 case included) passed,
       and make model's channel and pipeline models of the feed handler found no error.
   * - FR4
     - The line arbitration test loses 0.1% of packets on each line independently, so a
       packet is lost on both lines with probability 1e-6 and about 18% of runs of 200,000
       packets need a gap record, which that target forbids. Losses drawn that way would
       almost never exercise the retransmission target.
     - serious
     - The line arbitration test draws no loss common to both lines. The retransmission test
       draws 0.05% of packets lost on both lines explicitly, and 0.1% more on one line.
     - t_line_rate (seeds 1 to 3) and t_retx (seeds 1 and 2) passed.
   * - FR5
     - A heartbeat with S above E is taken and raises L, but it ends in neither a record nor
       a drop, so the rule that every frame has exactly one outcome fails for it.
     - minor
     - Heartbeat and end packets that are taken end as CONTROL, an outcome with its own
       counter.
     - t_heartbeat_gap passed, and so did the end-of-test accounting (FRAMES equals the sum
       of the outcome counters) of every harness test.
   * - FR6
     - A channel ends at E = 5,000,000 and is armed again with E = 1. The lines' early
       duplicate check still compares against the old E and drops the new session's frames.
     - minor
     - After arming, the early check is off for the channel until its new E is visible to
       both lines.
     - t_off_rearm passed.
   * - FR7
     - While records are stalled for 10,000 cycles no gap record can leave, so every gap open
       in that time outlives the gap bound.
     - minor
     - The gap bound, and the proof that checks it, assume records always ready.
     - t_bounded_loss passed.
   * - FR8
     - One channel runs at the input contract on both lines, with line B 425 cycles behind.
       Line A loses a packet, holds every later one until B's copy fills the gap, and the
       re-examinations then forward the held packets one a decision and fill the record
       queue. The sequencer took no event while the record queue lacked room, so B's
       duplicates and A's new packets, which push no record, waited as well. A catch-up
       longer than the arrival FIFOs absorb then refuses frames as OVF_CELLS.
     - serious
     - An arrival is classed a cycle after it is offered. A duplicate, a packet above E held
       behind a pending re-examination, an ARR_DROP and a packet of an ENDED channel wait
       only for room in their line's free queue, and a timer expiry waits for no free room.
       Assertions check that every push was counted in the room of its pick and that a packet
       so classed leaves E and the mode alone.
     - The sequencer unit testbench's record-room case (records stalled in a catch-up, the
       packets above E and the duplicates taken from both lines) passed, and failed on the RTL
       before the change with none of 6 packets taken. t_line_rate_one (seeds 1 and 2, in
       Verilator only) passed, as it did before the change, so it does not reach the fault.
   * - FR9
     - Both lines write a cell every cycle and the reader reads bank A. A frame that starts on
       the sub-bank where the one before it ended writes that sub-bank in two cycles in a row.
       The read waited for every queued write, so the reader lost a cycle at each change of
       the write phase and read 0.950 cells a cycle, against one in the architecture.
     - minor
     - The read goes ahead of queued writes to other cells, and the write queues have three
       entries, so that a change of the write phase is taken up by the queue. The read still
       waits where the changes pile up on one sub-bank while the bank's ports are fully used.
     - The buffer unit testbench's window with a change of phase at every frame passed, at
       0.997 to 0.998 cells a cycle (3 or 4 cycles lost, 3 of them to the first read), and
       lost 150 cycles on the RTL before the change. Its line-rate window reads 0.980 to 0.986
       cells a cycle.
   * - FR10
     - All 32 channels lose the same packet on both lines and the server is silent. The
       expiries are picked in round robin with arrivals and re-examinations, each of which can
       push a record of 24 beats, so the last channel's gap record can wait behind 96 such
       records and 31 gap records, far beyond the gap bound's constant of 256 cycles.
     - serious
     - The bound allows R + 2 waits of W = 48 x (3 x NUM_CH + 14) + NUM_CH cycles, which is
       5,312 cycles at 32 channels, and the channel's pending re-examination (FR11)
       (interface, section Bounds).
     - t_bounded_loss_all (seeds 1 and 2, in Verilator only) passed with gaps of at most
       1,280 and 1,506 cycles against bounds of 6,312 and 22,448, and t_bounded_loss
       passed.
   * - FR11
     - Line A holds 127 packets of channel X behind a loss, and line B, 100 cycles behind,
       forwards each of them first, which leaves A's heads at or below E while some 30
       other channels are pending. E then stops at a packet lost on both lines. X's
       re-examination frees one stale head an event and is offered once a rotation of the
       pending channels, so it ends some 12,400 cycles later, and no gap decision is taken
       before that. The bound of SKEW_WINDOW + R x RETX_TIMEOUT + (R + 1) x W had no term for
       it, and an expiry that found the re-examination pending lost its turn.
     - serious
     - The bound gains V = (H + 1) x 4 x NUM_CH x 48 cycles for H heads at or below E when E
       stops, up to 1,579,008 cycles at 32 channels, and one more W for the lost turn. The
       pick was not changed, so V stays large where many stale heads are held.
     - Stated in the interface only. No test builds the case, and t_bounded_loss_all (seeds 1
       and 2) passed well inside the bound without it.
   * - FR12
     - With CH_HOLD_LIMIT 1, a packet held while the channel's re-examination is pending takes
       the held cells over the limit but takes no gap decision, so the gap record comes from
       the event that ends the re-examination, not from that arrival as the bound said.
     - minor
     - The hold-limit bound names either decision and adds V.
     - t_bounded_loss_all seed 3 (the verification branch) passed at 8 cycles against 2,208,
       with no re-examination pending, so the added term is not exercised.
   * - FR13
     - A row of the interface's table of meeting requests still said that a cell write goes
       ahead of a read of the same sub-bank, against the architecture's new rule.
     - minor
     - The row states the new rule: a read goes ahead of queued writes to other cells and
       waits for a queued write to its own cell.
     - The buffer unit testbench checks every cell read against its write, and passed.
   * - FR14
     - The reader's change of sub-bank between two packets can meet the line's change of write
       phase on the same sub-bank, so that a read waits two cycles in a row, not at most one a
       cell as the bound's reason said.
     - minor
     - The bound allows up to 24 cycles of waiting in each record of 24 beats instead. That
       allowance is measured, not proved.
     - The buffer unit testbench (unit/feed_buf) saw at most 2 cycles lost within one packet
       and a longest wait of 2 cycles at full write load, and passed.
   * - FR15
     - The architecture said that a waiting arrival is classed once, in the cycle after its
       offer. A class kept while the arrival waits for its free queue could be many decisions
       old and let a forwarded packet into a full record queue.
     - minor
     - The RTL forms the class again in every cycle, and the architecture now says so.
     - The sequencer unit testbench passed with its assertions that every push was counted in
       the room of its pick.
   * - FR16
     - The architecture stated that a classed arrival with room is picked, which fails when
       both lines offer such an arrival in one cycle, since one event is picked a cycle.
     - minor
     - The assertion, as in the RTL, is that some event is picked in that cycle.
     - The sequencer unit testbench passed with the assertion.
   * - FN1
     - A channel is turned off with packets on its lists and armed again with a new start. If
       the lists were kept, the new session would find the old packets at their heads, and
       their cells would not be freed while the channel runs.
     - serious
     - Turning a channel off frees its held packets (DRAIN). Setting ENABLE arms it only once
       both lists are empty.
     - t_off_rearm passed.
   * - FN2
     - An end packet is taken while a gap below its S is open. If only the end packet's own
       decision could send the end record, the channel would never end when a later forward,
       re-examination or gap record moves E to the end.
     - minor
     - The end record is sent by whichever decision moves E to the stored end.
     - t_end_session passed.
   * - FN3
     - Line B runs 400 cycles behind line A with a skew window of 425 cycles. A loses 100 and
       then 130. B's copy of 100 fills the first gap 400 cycles after the window started and
       E runs to 130, but that window ends 25 cycles later, before B's copy of 130 arrives,
       so a needless request or gap record is made.
     - minor
     - The window restarts at every advance of E.
     - t_timer_fill passed.
   * - FN4
     - A re-examination pops a list head and forwards it. An event of the same channel in the
       next cycle read the hold store before the pop, so it still sees that head and
       forwards it again or takes G from it.
     - serious
     - The bypass of the previous cycle's write covers both list heads, including a head just
       popped or pushed.
     - make model's sequencer pipeline model (bnt_feed_pipe) found no error in 1,078,613
       states.

Budgets
=======

The budgets were recomputed from the interface's input contract, under which a frame of F
bytes takes (F + 24) x 0.034 cycles. A frame with no tag and no IPv4 options has
F = P + 62, for P payload bytes.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Budget
     - Figure
     - Arithmetic
   * - cycles per frame
     - 2.86 to 52.4
     - (60 + 24) x 0.034 = 2.86 for the shortest frame, and (1500 + 14 + 4 + 24) x 0.034 =
       52.4 for a 1,500-byte IPv4 packet with a tag. The figure of 45 cycles given for the
       plan was too low.
   * - one-message frame
     - 3.67 cycles
     - (14 + 20 + 8 + 20 + 2 + 20 + 24) x 0.034 = 108 x 0.034 = 3.67
   * - arrivals
     - 0.68 a cycle
     - the shortest frame that can be admitted has 62 bytes, so 2 / ((62 + 24) x 0.034) =
       2 / 2.92 = 0.68 from both lines
   * - record beats
     - 0.58 a cycle
     - only one copy of a packet makes a record, and with messages of 20 to 60 bytes the
       worst payload is P = 65, so (1 + 2) / ((65 + 86) x 0.034) = 3 / 5.13 = 0.58. For any
       frame at the input contract the worst is P = 1, with 2 / 2.96 = 0.68.
   * - bank port load
     - 0.46 of a sub-bank's cycles
     - a line writes at most 23 / ((1409 + 86) x 0.034) = 0.45 cells a cycle, half into each
       sub-bank, and the same cells are read once, so 0.23 + 0.23 = 0.46. At peak, writes
       and a packet read each take one cycle in two.
   * - decision loop
     - 1.9 ns of 2.353
     - 0.1 clock to output + 0.2 bypass select + 1.25 64-bit compare + 0.25 decision and
       E select + 0.1 setup = 1.9 ns
   * - hold descriptors
     - 116 of 128
     - 425 / 3.67 = 116 one-cell packets of one channel held over a skew of 425 cycles, in
       116 of 512 cells
   * - gap bound wait W
     - 5,312 cycles
     - 48 x (3 x 32 + 14) + 32 = 5,312 at 32 channels, a record of 24 beats taking at most
       48 cycles (interface, section Bounds). The constant of 256 cycles given before allowed
       for 8 records ahead of the gap record and no other channel's expiry.
   * - gap bound term V
     - up to 1,579,008 cycles
     - (256 + 1) x 4 x 32 x 48 = 1,579,008 at 32 channels with both hold stores full of
       stale heads of the gap's channel, and 0 with none.
