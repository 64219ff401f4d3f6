#include "tb_tests.h"

namespace feedtb {

namespace {

uint32_t mode_of(Env& env, int channel) { return env.apb_read(channel_reg(channel, kChStatus)) & 7; }

// One line's hold store is filled by one channel, and then three other channels, in RUN, WAIT
// and RECOVER with nothing held on that line, get a packet there that would be held. Line A
// first, then line B.
void hold_others(Env& env, int line, int first_channel) {
  const int other = 1 - line;
  const int filler = first_channel;
  const int running = first_channel + 1;
  const int waiting = first_channel + 2;
  const int asking = first_channel + 3;
  for (int c : {filler, running, waiting, asking}) env.streams.shapes[c] = {20, 20};
  env.enable(filler);
  env.enable(running);
  env.enable(waiting);
  env.enable(asking, false, true);
  env.server.policy.line = other;

  const uint64_t x = env.settings.channels[filler].start;
  const uint64_t y = env.settings.channels[running].start;
  const uint64_t w = env.settings.channels[waiting].start;
  const uint64_t z = env.settings.channels[asking].start;
  const int fill = kHoldDescriptors + 12;
  const uint64_t overflow_before = counter_now(env, line_counter(line, kOvfHold));
  const uint64_t retx_before = env.checker.retx_records;
  uint64_t t0 = env.cycle() + 4;

  // asking: message z lost on both lines and z + 1 on this line, so both lines are past E and
  // z is requested; waiting: w lost on the other line, which is past E with w + 1 held
  send_packet(env, other, asking, z + 1, 1, t0);
  send_packet(env, line, asking, z + 2, kHeartbeat, t0);
  send_packet(env, other, waiting, w + 1, 1, t0 + 20);

  // filler: this line loses x and brings the next packets, which fill its store
  for (int i = 1; i <= fill; i++) send_packet(env, line, filler, x + i, 1, t0 + 40);

  // one packet a channel that would be held while the store is full
  send_packet(env, line, running, y + 1, 1, t0 + 40);
  send_packet(env, line, waiting, w + 1, 1, t0 + 40);
  send_packet(env, line, asking, z + 2, 1, t0 + 40);
  env.run_until([&] { return env.lines[line].idle(); }, 20000, "the filling line idle");
  env.step(40);
  uint32_t free_descriptors = env.apb_read(kRegHoldFree) >> (16 * line) & 0xff;
  uint32_t asking_mode = mode_of(env, asking);
  uint32_t running_mode = mode_of(env, running);

  // the other line brings every packet that this line lost, z comes from the server
  uint64_t t1 = env.cycle() + 4;
  for (int i = 0; i <= fill; i++) send_packet(env, other, filler, x + i, 1, t1);
  send_packet(env, other, running, y, 2, t1);
  send_packet(env, other, asking, z + 2, 1, t1);
  settle(env, 400, 100000);
  env.run_until([&] { return env.checker.tracks[asking].e == z + 3; }, 20000, "the asking channel recovered");
  settle(env, 200);

  const char* name = line == 0 ? "A" : "B";
  uint64_t overflow = counter_now(env, line_counter(line, kOvfHold)) - overflow_before;
  expect(env, free_descriptors == 0, "line %s's hold store has %u free descriptors while full", name, free_descriptors);
  expect(env, running_mode == kModeWait && asking_mode == kModeRecover, "line %s: modes after the drops: running %s, asking %s",
         name, mode_name(static_cast<int>(running_mode)), mode_name(static_cast<int>(asking_mode)));
  expect(env, overflow == static_cast<uint64_t>(fill - kHoldDescriptors + 3), "OVF_HOLD_%s %llu, expected %d", name,
         static_cast<unsigned long long>(overflow), fill - kHoldDescriptors + 3);
  expect(env, env.checker.tracks[filler].e == x + fill + 1 && env.checker.tracks[filler].gaps == 0,
         "filler records end at %llu with %llu gaps", static_cast<unsigned long long>(env.checker.tracks[filler].e),
         static_cast<unsigned long long>(env.checker.tracks[filler].gaps));
  expect(env, env.checker.tracks[running].e == y + 2 && env.checker.tracks[running].gaps == 0,
         "running channel records end at %llu with %llu gaps", static_cast<unsigned long long>(env.checker.tracks[running].e),
         static_cast<unsigned long long>(env.checker.tracks[running].gaps));
  expect(env, env.checker.tracks[asking].e == z + 3 && env.checker.tracks[asking].gaps == 0 && env.checker.retx_records == retx_before + 1,
         "asking channel records end at %llu with %llu gaps and %llu retransmissions",
         static_cast<unsigned long long>(env.checker.tracks[asking].e),
         static_cast<unsigned long long>(env.checker.tracks[asking].gaps),
         static_cast<unsigned long long>(env.checker.retx_records - retx_before));
  const auto& history = env.checker.history[waiting];
  bool reported = history.size() == 2 && history[0].type == fr::kRecordGap && history[0].seq == w &&
                  history[0].lost_count == 1 && history[1].type == fr::kRecordData && history[1].seq == w + 1;
  expect(env, reported, "waiting channel: %zu records, expected a gap of message %llu and the data of %llu", history.size(),
         static_cast<unsigned long long>(w), static_cast<unsigned long long>(w + 1));
}

}  // namespace

FEED_TEST(t_cover_hold_others, 600000) {
  env.settings.skew_window = 65535;
  env.settings.retx_timeout = 60000;
  env.start();
  env.server.policy.latency = 4000;
  env.checker.allow_gaps = true;
  hold_others(env, 0, 20);
  hold_others(env, 1, 24);
  env.finish();
  note(env, "each line's store full of %d held packets, with a packet dropped as OVF_HOLD for channels in RUN, WAIT and RECOVER",
       kHoldDescriptors);
}

// a learning channel in ARMED: a retransmission is a duplicate and learns nothing, an end packet
// as the first packet ends the session at once, a channel is turned off while ARMED, and a long
// frame of another session whose header met the channel in ARMED is decided after a short first
// packet of the other line, in RUN, WAIT and RECOVER
FEED_TEST(t_cover_armed, 400000) {
  env.settings.skew_window = 4;
  env.settings.retx_timeout = 60000;
  env.start();
  env.accounting.channels_static = false;
  env.accounting.model_counters = false;
  env.accounting.model_records = false;
  env.checker.allow_gaps = true;
  env.server.policy.silent = true;

  // a retransmission before the first packet, which is an end packet
  const int ended = 20;
  fr::Session learned = fr::session_bytes("ARMEDEND01");
  const uint64_t s = 5000;
  env.enable(ended, true, true);
  env.checker.arm(ended, s, learned);
  send_packet(env, 1, ended, s - 3, 2, 0, true);
  settle(env);
  uint32_t after_retx = env.apb_read(channel_reg(ended, kChStatus));
  expect(env, (after_retx & 7) == kModeArmed && !(after_retx & (1u << 5)),
         "after a retransmission in ARMED: CH_STATUS 0x%08x, expected ARMED and nothing learned", after_retx);
  send_packet(env, 0, ended, s, kEndOfSession);
  settle(env);
  uint32_t status = env.apb_read(channel_reg(ended, kChStatus));
  expect(env, (status & 7) == kModeEnded && (status & (1u << 5)), "after the first end packet: CH_STATUS 0x%08x", status);
  expect(env, env.checker.tracks[ended].ended && env.channel_e(ended) == s, "no end record at %llu",
         static_cast<unsigned long long>(s));

  // turned off while ARMED, then from RUN
  const int off = 21;
  env.enable(off, true);
  expect(env, mode_of(env, off) == kModeArmed, "channel %d not ARMED", off);
  env.disable(off);
  env.step(kCtrlSettle);
  expect(env, mode_of(env, off) == kModeOff, "channel %d not OFF after ENABLE was cleared in ARMED", off);
  env.checker.disarm(off);
  env.enable(off);
  env.disable(off);
  env.step(kCtrlSettle);
  env.checker.disarm(off);

  // a padded frame of another session on one line, and a short first packet on the other,
  // then nothing more (RUN), a packet past E and a long window (WAIT), or that and a window of
  // 4 cycles that ends in a request (RECOVER)
  fr::Session first = fr::session_bytes("FIRSTPKT01");
  fr::Session late = fr::session_bytes("LATEFRAME2");
  int rounds = 0;
  for (int mode : {kModeRun, kModeWait, kModeRecover}) {
    env.settings.skew_window = mode == kModeWait ? 2000 : 4;
    env.program_globals();
    for (int long_line : {1, 0}) {
      const int channel = 22 + rounds;
      const int short_line = 1 - long_line;
      const uint64_t e = 100 * static_cast<uint64_t>(rounds + 1);
      env.enable(channel, true, mode == kModeRecover);
      env.checker.arm(channel, e, first);
      uint64_t t = env.cycle() + 4;
      PacketPlan padded;
      padded.channel = channel;
      padded.seq = e;
      padded.count = 1;
      padded.session = late;
      padded.padding = 1300;
      env.send(long_line, padded, t * kWireUnit);
      send_packet(env, short_line, channel, e, 1, t + 1);
      if (mode != kModeRun) send_packet(env, short_line, channel, e + 2, 1, t + 1);
      settle(env, 200);
      rounds++;
    }
  }
  uint64_t session_a = counter_now(env, line_counter(0, kErrSession));
  uint64_t session_b = counter_now(env, line_counter(1, kErrSession));
  expect(env, session_a == 3 && session_b == 3, "ERR_SESSION %llu on line A and %llu on line B, expected 3 each",
         static_cast<unsigned long long>(session_a), static_cast<unsigned long long>(session_b));
  expect(env, mode_of(env, 26) == kModeRecover && mode_of(env, 27) == kModeRecover, "the last two channels not in RECOVER");

  // the requests stay unanswered, so the held packets are drained
  for (int c = 22; c < 22 + rounds; c++) {
    env.disable(c);
    env.checker.disarm(c);
  }
  settle(env, 100);
  env.finish();
  note(env, "retransmissions dropped in ARMED, a session ended by its first packet, a channel turned off while ARMED, and %d frames of another session decided after the first packet",
       rounds);
}

// Frames whose header met a running channel and that are decided after the channel ended, and
// after ENABLE was cleared before and after the sequencer turned the channel off.
FEED_TEST(t_cover_late, 400000) {
  env.settings.skew_window = 60000;
  env.start();
  env.accounting.channels_static = false;
  env.accounting.model_counters = false;
  env.accounting.model_records = false;

  // line A holds six packets and the end, line B fills E, and the re-examinations forward the
  // held packets and send the end record while a padded copy of the last two on B and a padded
  // heartbeat on A are still arriving
  const int ended = 10;
  env.streams.shapes[ended] = {20, 20};
  int decided_after_end = 0;
  for (int round = 0; round < 3; round++) {
    env.settings.channels[ended].start = 1000 * static_cast<uint64_t>(round + 1);
    env.enable(ended);
    const uint64_t s = env.settings.channels[ended].start;
    uint64_t t = env.cycle() + 4;
    for (int i = 1; i <= 6; i++) send_packet(env, 0, ended, s + static_cast<uint64_t>(i), 1, t);
    send_packet(env, 0, ended, s + 7, kEndOfSession, t);
    send_packet(env, 1, ended, s, 1, t + 40);
    PacketPlan data;
    data.channel = ended;
    data.seq = s + 5;
    data.count = 2;
    data.padding = 1200;
    env.send(1, data, (t + 40) * kWireUnit);
    PacketPlan heartbeat;
    heartbeat.channel = ended;
    heartbeat.seq = s + 7;
    heartbeat.count = kHeartbeat;
    heartbeat.padding = 1300;
    env.send(0, heartbeat, (t + 40 + 5 * static_cast<uint64_t>(round)) * kWireUnit);
    settle(env, 200);
    expect(env, env.checker.tracks[ended].ended && env.checker.tracks[ended].e == s + 7,
           "round %d: records end at %llu, ended %d, expected the end at %llu", round,
           static_cast<unsigned long long>(env.checker.tracks[ended].e), env.checker.tracks[ended].ended,
           static_cast<unsigned long long>(s + 7));
    env.disable(ended);
    env.step(20);
    env.checker.disarm(ended);
    decided_after_end++;
  }

  // ENABLE cleared while a padded frame is on line A, from its sixth beat to after its end
  const int drained = 11;
  int forwarded = 0;
  int dropped = 0;
  for (int offset = 0; offset < 24; offset++) {
    env.enable(drained);
    env.run_until([&] { return mode_of(env, drained) == kModeRun; }, 2000, "channel armed");
    const uint64_t records = env.checker.data_records;
    const uint64_t s = env.settings.channels[drained].start;
    PacketPlan plan;
    plan.channel = drained;
    plan.seq = s;
    plan.count = 1;
    plan.padding = 1300;
    env.send(0, plan, (env.cycle() + 4) * kWireUnit);
    env.run_until([&] { return env.lines[0].frame_offset() >= 6 * kBeatBytes; }, 2000, "sixth beat");
    env.step(static_cast<uint64_t>(offset));
    env.disable(drained);
    settle(env, 100);
    if (env.checker.data_records > records) {
      forwarded++;
    } else {
      dropped++;
    }
    env.checker.disarm(drained);
  }
  uint64_t drain = counter_now(env, line_counter(0, kDrain));
  expect(env, drain == static_cast<uint64_t>(dropped) && dropped > 0,
         "DRAIN_A %llu, %d frames not forwarded", static_cast<unsigned long long>(drain), dropped);
  env.finish();
  note(env, "%d sessions ended with frames in flight; ENABLE cleared during 24 frames: %d drained, %d forwarded",
       decided_after_end, dropped, forwarded);
}

// RETX_MAX_COUNT 0 asks for one message a request
FEED_TEST(t_cover_max_count, 200000) {
  env.settings.retx_max_count = 0;
  env.settings.retx_timeout = 2000;
  env.start();
  const int channel = 31;
  env.enable(channel, false, true);
  env.server.policy.latency = 100;
  no_drops(env);

  uint64_t e = env.settings.channels[channel].start;
  send_both(env, channel, e, 1, 10);
  settle(env);
  size_t before = env.server.seen.size();
  send_both(env, channel, e + 4, 2, 10);
  settle(env, 400);
  env.run_until([&] { return env.checker.tracks[channel].e == e + 6; }, 20000, "the gap recovered");
  settle(env);
  env.finish();
  bool single = env.server.seen.size() > before;
  for (size_t i = before; i < env.server.seen.size(); i++) single = single && env.server.seen[i].count == 1;
  expect(env, single && env.server.seen.size() - before == 3, "%zu requests after the gap, expected 3 of one message",
         env.server.seen.size() - before);
  expect(env, env.checker.tracks[channel].gaps == 0, "%llu gap records",
         static_cast<unsigned long long>(env.checker.tracks[channel].gaps));
  note(env, "a gap of three messages asked for one message at a time");
}

}  // namespace feedtb
