=====================================
Benitoite feed handler verification
=====================================

bnt_feed is checked against the Benitoite feed handler interface at three levels. Unit
testbenches drive the receive pipeline, the packet buffer, the sequencer, and the request,
output and register units against models of their own. A C++ harness drives the whole block
from its ports, with two lines, a retransmission server, a record sink and a
transaction-level reference model behind it. Two Murphi models check the channel protocol
and the sequencer pipeline (make model). ``make coverage`` measures what the unit and
harness runs reach, as line and branch coverage of the RTL and as cover points bound into
the design.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Check
     - Target
     - What it checks
   * - tb_feed_rx (dv/unit/feed_rx)
     - make test
     - bnt_feed_rx against the interface's frame rules: resynchronisation after reset, every
       header shape, payload offset and frame end, every fault and pairs of faults in the
       outcome table's order, the early duplicate check, cell and arrival-slot admission
       against the sub-bank counts, the cells written and returned, and the arrival events
       and counter pulses. Three seeds.
   * - tb_feed_buf (dv/unit/feed_buf)
     - make test
     - bnt_feed_buf against a model of every cell: reservations, returns, cell writes and
       links, the packet reader's cells and order, the walkers, free counts and avail, with
       random traffic and a reset in mid-traffic. It also measures the reader's rate. Three
       seeds.
   * - tb_feed_seq (dv/unit/feed_seq)
     - make test
     - bnt_feed_seq against a model of the channels written from the interface's sections
       Decisions, Gap rules and Channel modes: the decision table, the FR3 pattern, every
       outcome, a full hold store, learning, the session's end, turning off and arming again,
       random traffic with losses and small windows, and record back-pressure. Three seeds.
   * - tb_feed_small (dv/unit/feed_small)
     - make test
     - bnt_feed_req, bnt_feed_out and bnt_feed_csr: request frames against the interface's
       table with their checksum and round robin, record header beats and payload beats with
       their keep, and every register, counter and interrupt cause. Three seeds.
   * - harness, always on (dv/feed/tb)
     - make test
     - In every harness test: the records of each channel tile its sequence space from the
       E at which it was armed, each data record's payload equals the messages sent, its
       source names a line that sent the packet, a gap record starts at E and no record
       follows the end record. Every request frame is parsed against the interface's table
       (addresses, session, first message at or above the delivered E, count from 1 to
       RETX_MAX_COUNT). The record and request streams keep valid and payload until taken
       and stay low in reset. At the end of a test the block must be idle with every cell
       and descriptor free, FRAMES must equal the sum of the outcome counters, the error and
       channel counters must equal the frames sent, RECORD, REC_* and MSG_LOST the records
       seen, REQUESTS the frames seen and REC_STALL the cycles counted at the port, and the
       counters and records must equal the reference model's where the test's timing makes
       them exact. The design's own concurrent assertions run in every test.
   * - make model
     - make model (outside CI)
     - The channel protocol and the sequencer pipeline: no message delivered twice or out of
       order, records that tile the sequence space, and no deadlock, as listed in the
       Benitoite feed handler models document.

Harness tests
=============

Each harness test is a line of dv/feed/tb/tests.list and runs with every always-on check
above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and its own checks
   * - t_smoke (2 seeds)
     - 24 packets of one channel, line A 30 cycles ahead, so every copy of line B must be a
       duplicate.
   * - t_data_path (2 seeds)
     - 3,000 packets on 32 channels with heartbeats, every header shape, skew and drift, and
       gaps between beats. Every message must be delivered.
   * - t_latency
     - In-order packets one at a time, of every size and header shape, on either line. The
       header beat must leave within 8 cycles of the last input beat.
   * - t_line_rate (3 seeds)
     - The line arbitration target at 5,000 packets a line, at skews of 425, 0 and 257 cycles
       (200,000 in ``make -C dv/feed/tb full``).
   * - t_retx (2 seeds)
     - The retransmission target over 24,000 packets a line. Seed 2 has a server that loses,
       cuts and splits answers.
   * - t_bounded_loss
     - A silent server. Every gap must end as a gap record within the bound.
   * - t_errors
     - One faulty copy in each error class per 100 packets at the input contract. Each must
       be counted once and none forwarded.
   * - t_backpressure
     - Records ready half the time, then stalled for 10,000 cycles.
   * - t_rec_stall
     - Two record stalls of 20,000 cycles with both lines at the input contract. SEQ_STALL
       must count.
   * - t_same_cycle, t_copy_in_seq
     - Both copies of a packet ending in the same cycle, and the second copy ending 1 to 12
       cycles after the first.
   * - t_skip
     - Lines that cut the message stream into different packets, so records skip messages.
   * - t_heartbeat_gap
     - Heartbeats that put one or both lines past E, with and without retransmission.
   * - t_timer_fill
     - A gap filled around the cycle its window or its retransmission timeout expires.
   * - t_late_retx
     - Answers after their gap was reported, an answer ahead of E, and answers with count 0
       and 0xFFFF.
   * - t_end_session
     - End of session with nothing held and with packets held, then armed again.
   * - t_off_rearm
     - A channel turned off with 40 packets a line held and a request outstanding, then armed
       again at a lower E, and cleared and set in back-to-back writes while it drains.
   * - t_session
     - A learned session from a data packet and from a heartbeat, a programmed one with frames
       of another session, and a learned session in request frames.
   * - t_hold_full
     - Line A's hold store filled by one channel while line B trails, line A alone, and a
       channel past its hold limit, whose gap must be reported within 256 cycles.
   * - t_subbank_full
     - One channel held in a gap fills bank A while another flows through it in 3-cell
       frames. Bank A must run out of cells and every payload must stay intact.
   * - t_fr3
     - The FR3 pattern of the Design review document against 16 other channels.
   * - t_reset
     - Reset in mid-frame, with packets held and a request outstanding, register reads in the
       first cycle after reset, and a frame that starts in the first cycle after reset.
   * - t_regs
     - Reset values, read-write masks, read-only and unmapped addresses, counters, CNT_CLR and
       the interrupt.
   * - t_random (8 seeds)
     - Random settings, channels, learning, retransmission, losses, skew, heartbeats, header
       shapes, faults, server behaviour, record and request back-pressure and session ends.
   * - t_model_* (12 tests)
     - The counterexamples of the protocol models, replayed at the ports, as listed in the
       Benitoite feed handler models document.
   * - t_cover_hold_others
     - Line A's hold store is filled by one channel, and channels in RUN, WAIT and RECOVER
       that hold nothing on line A then get a packet there that would be held. Each must be
       dropped as OVF_HOLD, the RUN channel must go to WAIT, the WAIT channel's gap must be
       reported at once and the RECOVER channel's gap recovered from the server.
   * - t_cover_armed
     - A retransmission that reaches a learning channel in ARMED must be dropped and learn
       nothing. An end packet as a channel's first packet must end the session at once. A
       channel is turned off while ARMED.
   * - t_cover_late
     - Three sessions whose end record is sent by a re-examination while a padded copy of
       the last held packets and a padded heartbeat are still arriving, so that both are
       decided after the channel ended. Then ENABLE is cleared at 24 points from the sixth
       beat of a padded frame to after its end. Every frame that is not forwarded must be
       counted as DRAIN.
   * - t_cover_max_count
     - RETX_MAX_COUNT 0, so a gap of three messages must be asked for in three requests of one
       message.

Features and tests
==================

Cover point names are those of dv/cover/bnt_feed_cov.sv, as ``group.coverpoint``.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Rule (interface section)
     - Tests
     - Cover points
   * - Input contract and framing: one beat a cycle at most, no ready, resynchronisation
       after reset (Input contract, Reset)
     - tb_feed_rx. t_line_rate, t_data_path (gaps between beats), t_reset.
     - cg_outcome.cp_resync
   * - Taken frames: EtherType and tag, IHL and options, lengths, padding, fields at their
       offsets (Taken frames)
     - tb_feed_rx (every header shape). t_data_path, t_latency, t_random.
     - cg_header.*
   * - Payload kept as it came, cells and realignment (Records, Taken frames)
     - tb_feed_rx, tb_feed_buf. Payload compare in every test. t_latency.
     - cg_align.*, cg_record.cp_last_beat
   * - Channel match: group, server, lowest channel, only modes that take frames (Channel
       match)
     - tb_feed_rx. t_session, t_reset (frames after reset meet channels that are off),
       t_off_rearm, t_random.
     - cg_outcome.cp_err_channel, cg_outcome.cp_retx
   * - Session: programmed, learned, another session's frames (Channel match, Channel modes)
     - tb_feed_rx, tb_feed_seq. t_session, t_cover_armed.
     - cg_outcome.cp_err_session_header, cg_outcome.cp_err_session_seq
   * - Frame outcomes and their order, early duplicate drop (Errors and outcomes)
     - tb_feed_rx (every fault and pairs of faults). End-of-test accounting in every test.
       t_errors, t_regs (ERR_TUSER).
     - cg_outcome.*
   * - Records: header fields, payload beats, keep and last (Records)
     - tb_feed_small. Record checks in every test.
     - cg_record.*
   * - Records tile the sequence space, in order per channel (Records)
     - Record checks in every test. tb_feed_seq (tiling check).
     -
   * - Channel modes: arming with and without LEARN, OFF, ENDED and arming again
       (Channel modes)
     - tb_feed_seq. t_session, t_end_session, t_off_rearm, t_cover_armed.
     - cg_decision.cp_arm, cg_decision.cp_turn_off
   * - Decisions: duplicate, forward with skip, hold, heartbeat and end packets,
       retransmissions in every mode (Decisions)
     - tb_feed_seq. t_smoke, t_skip, t_heartbeat_gap, t_late_retx, t_end_session,
       t_cover_armed, t_random.
     - cg_decision.*
   * - Re-examination: one head an event, freed or forwarded, then the gap rules
       (Decisions)
     - tb_feed_seq. t_fr3, t_model_popped_head, t_model_fr3_stale_head,
       t_model_stale_head_freed.
     - cg_decision.cp_forward_held, cg_decision.cp_free_held, cg_decision.cp_reexam_end
   * - Gap rules: hold limit, RECOVER kept, WAIT and the skew window, definite gap, request
       or report, G (Gap rules)
     - tb_feed_seq. t_heartbeat_gap, t_timer_fill, t_hold_full (hold limit), t_bounded_loss,
       t_retx, t_cover_hold_others, t_model_gap_end_from_l, t_model_gap_end_from_head.
     - cg_gap.cp_end, cg_decision.cp_gap_rules, cg_decision.cp_request,
       cg_decision.cp_request_at_expiry, cg_decision.cp_report_at_expiry
   * - Requests: count min(G - E, RETX_MAX_COUNT), repeats, timeout and retries, frame
       fields (Request frame, Gap rules)
     - tb_feed_small. Request checks in every test. t_retx, t_late_retx, t_heartbeat_gap,
       t_cover_max_count.
     - cg_decision.cp_request_at_expiry, cg_room.cp_tx_stall
   * - Bounds: gap record within the bound, hold limit within 256 cycles (Bounds)
     - t_bounded_loss, t_hold_full.
     - cg_gap.cp_end.reported_by_hold_limit
   * - Skew and hold store: OVF_HOLD handled as a gap (Skew, Gap rules)
     - tb_feed_seq. t_hold_full, t_line_rate, t_cover_hold_others.
     - cg_decision.cp_ovf_hold, cg_room.cp_hold_a_full, cg_room.cp_hold_b_full
   * - Cells: sub-bank admission, OVF_CELLS, cells free when idle (Where requests meet)
     - tb_feed_rx, tb_feed_buf. t_subbank_full, t_rec_stall, t_backpressure. Free cells at the
       end of every test.
     - cg_room.cp_sub_*, cg_outcome.cp_ovf_cells
   * - Record back-pressure: no deadlock, drops counted, REC_STALL and SEQ_STALL, arrivals that
       push no record taken while records wait (Performance, Counters)
     - t_backpressure, t_rec_stall, t_random.
     - cg_room.cp_rec_stall, cg_room.cp_seq_stall, cg_room.cp_duplicate_records_held,
       cg_room.cp_hold_records_held
   * - Draining: held packets freed as DRAIN, DRAINED, arming after the drain (Channel modes)
     - tb_feed_seq. t_off_rearm, t_model_arm_with_held, t_cover_late.
     - cg_decision.cp_drain, cg_decision.cp_drain_held, cg_gap.cp_end.drained
   * - Session end: stored end, end record after the record that reaches it (Decisions)
     - tb_feed_seq. t_end_session, t_model_end_by_any_decision, t_cover_armed, t_cover_late.
     - cg_decision.cp_end_at_arrival, cg_decision.cp_end_at_reexam, cg_record.cp_type
   * - Where requests meet (the rows on lines, channels, gaps, requests and room)
     - t_same_cycle, t_copy_in_seq, t_timer_fill, t_model_expiry_while_pending,
       t_model_state_bypass, t_model_pushed_head, t_model_popped_head, t_session, t_late_retx,
       t_off_rearm, t_hold_full, t_subbank_full, t_cover_armed, t_cover_late, t_random.
     - cg_gap.cp_end, cg_room.cp_tx_stall
   * - Reset: ports low in reset, registers and counters cleared, first frame discarded,
       access in the first cycle after reset (Reset)
     - tb_feed_rx, tb_feed_buf (reset in mid-traffic). t_reset.
     - cg_outcome.cp_resync
   * - Registers: map, access rules, counters, held word, interrupts (Registers)
     - tb_feed_small. t_regs, t_off_rearm (DRAINED). End-of-test counter checks in every
       test.
     -
   * - Performance: line arbitration, latency, retransmission, bounded loss, errors,
       back-pressure (Performance)
     - t_line_rate, t_latency, t_retx, t_bounded_loss, t_errors, t_backpressure, and
       ``make -C dv/feed/tb full``.
     -

Cover points
============

The cover points are SystemVerilog covergroups in dv/cover/bnt_feed_cov.sv, bound into
bnt_feed by dv/cover/bnt_feed_bind.sv. They read the ports, the counter pulses, avail, the
free descriptors and the record hand-over between the units at bnt_feed level, and the ports
of the sequencer's decide step (bnt_feed_seq_decide). They are compiled into the feed harness only for
``make coverage``, with Verilator's ``--coverage-user``. Every bin is a cover point,
including each bin of a cross. The frames of each line are parsed at the port from their
first beat and paired, in order, with the FRAMES pulse of their outcome, so that header
shapes and payload offsets are counted for admitted frames only.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Bins
   * - cg_header
     - Admitted frames without and with a tag, with IHL 5, 6 to 14 and 15. One beat, two
       beats and more. Padding past H + T.
   * - cg_align
     - The payload's first byte at each of the 12 offsets from byte 62 to 106, crossed with
       the last cell within one input beat or across two.
   * - cg_outcome
     - On each line: ERR_TUSER, ERR_LENGTH, ERR_IPV4, ERR_PROTO, ERR_FRAG, ERR_CHANNEL,
       ERR_SESSION at the header and by the sequencer, DUPLICATE at the header and by the
       sequencer, OVF_CELLS, OVF_HOLD, DRAIN, RECORD, CONTROL, RESYNC and RETX.
   * - cg_decision
     - Each decision against the channel's mode at the decision. Arrivals: forward from a
       line (ARMED, RUN, WAIT, RECOVER), forward of a retransmission (RECOVER), duplicate
       (ARMED, RUN, WAIT, RECOVER, ENDED), hold and OVF_HOLD (RUN, WAIT, RECOVER), heartbeat
       or end taken (ARMED, RUN, WAIT, RECOVER, ENDED), end record at the end packet (ARMED,
       RUN), ERR_SESSION (RUN, WAIT, RECOVER), DRAIN (OFF, RUN) and a bad admitted frame
       freed (RUN). Service events: turn off (ARMED, RUN, WAIT, RECOVER, ENDED), a drained
       packet (OFF), a packet freed after the end (ENDED), arming to ARMED and to RUN, the
       re-examination's end record, forwarded head and freed head (WAIT, RECOVER), and the
       re-examination that finds no head at or below E (RUN, WAIT, RECOVER). Expiries: first request (WAIT), repeat (RECOVER), report at
       the window's end (WAIT) and after the last retry (RECOVER). The gap rules after an
       arrival that leaves E (to RUN, to WAIT, RECOVER kept), and a request at an arrival, a
       re-examination and an expiry.
   * - cg_gap
     - How a gap at E ends: filled by the other line in WAIT, filled by a line while a request
       is outstanding, recovered by a retransmission, reported at the window's end, reported
       as definite with RETX clear, reported after the first request and after repeats,
       reported by the hold limit, and drained by turning the channel off.
   * - cg_room
     - No cell available in each sub-bank of each bank, no hold descriptor on each line, a
       record stalled on a header beat and on a payload beat, SEQ_STALL, a request held by
       i_tx_tready, and a duplicate and a held packet decided while a record waits for
       bnt_feed_out.
   * - cg_record
     - Data, gap and end records at the port, data records from each of the four sources, and
       a payload's last beat whole and partial.

Coverage gate
=============

``make coverage`` builds the feed handler's unit testbenches (feed_buf, feed_rx, feed_seq,
feed_small) and its harness with line and branch coverage under build/coverage/feed, runs the
same seeds and the same harness list as ``make test``, and runs dv/coverage.py on the files of
rtl/feed/bnt_feed.f, the library modules among them. Its figures are kept apart from the
bridge's, which are measured from the bridge's own runs. A source point counts as reached
when any instance in any run reached it. The target fails when a run fails that is not in
dv/known_issues.txt, when a run leaves no coverage file, when the feed handler's line or
branch coverage after exclusions is below 90%, when a cover point was never hit, or when an
exclusion in dv/coverage_exclusions.txt no longer matches its source line or excludes no
point. It prints the figures of each RTL file and the hit count of every cover point, and
writes build/coverage/feed/cover_points.txt and the uncovered RTL points. Before its three
exclusions the feed handler reaches 99.7% of its lines (343 of 344) and 99.6% of its branches
(490 of 492).

.. list-table:: Results of make coverage, feed handler
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Target
     - Measured
   * - RTL lines reached, after exclusions
     - 90%
     - 100.0% (343 of 343)
   * - RTL branches reached, after exclusions
     - 90%
     - 100.0% (488 of 488)
   * - Cover points hit
     - every one
     - 169 of 169

Not checked
===========

* Some pairs of decision and mode cannot occur under the interface's rules, so they have no
  cover point. A re-examination finds held heads only in WAIT or RECOVER, because a channel
  with packets held has a line past E, and a stored end above E keeps the end packet's line
  past E until E reaches it. Other pairs can occur but have no cover point and no directed
  test: a retransmission forwarded in RUN or WAIT (an answer that arrives before a line's
  copy, or after a report that left part of its gap open), DRAIN decided in ARMED, WAIT,
  RECOVER or ENDED, and a heartbeat or end packet taken in ARMED from a retransmission.
  ERR_SESSION by the sequencer is reached only for frames whose header met a learning
  channel in ARMED.
* The two branches of bnt_feed_seq_decide that keep a line's L when a data packet ends below
  it, one for a packet that is forwarded or dropped and one for a packet dropped as OVF_HOLD,
  are kept out of the coverage figures. A line delivers one channel's packets in order, so
  such a packet is never sent.
* The channel table's write decode has a default item that only the read-only channel
  registers would reach, and a write to them is refused before the decode, so it is
  excluded from the coverage figures.
* The decision cover points read the ports of the decide step inside bnt_feed_seq, which are
  not ports of the block, so a change of those ports must be followed in the bind file.
* The frames of a line are paired with their outcomes by order. Two assertions in the cover
  module check that every outcome finds a frame and that no more than eight frames wait.
* The rows of Where requests meet on register timing (an APB write within 8 cycles before a
  frame is matched, CNT_CLR within two cycles of a counter event, and a write of 1 to an
  IRQ_STATUS bit in its event's cycle) have no directed test. tb_feed_small's random accesses
  can meet them but do not count them.
* Coverage and ``make -C dv/feed/tb full`` run in Verilator only. The unit testbenches and the
  harness list of ``make test`` run in Verilator and in the second simulator.
* The 64-bit counters are not run past 2^32 events, so the carry into the high word is not
  reached.
