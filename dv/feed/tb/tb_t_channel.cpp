#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

namespace {

uint32_t status_of(Env& env, int channel) { return env.apb_read(channel_reg(channel, kChStatus)); }

}  // namespace

// end of session with nothing held and with packets held, then armed again. Line B's copies
// come well after the channel ends, because a frame matched just before it ended may be
// counted either way.
FEED_TEST(t_end_session, 400000) {
  env.settings.skew_window = 300;
  env.start();
  const int plain = 10;
  const int held = 11;
  env.enable(plain);
  env.enable(held);
  env.accounting.channels_static = false;
  no_drops(env);

  // nothing held: E is at the session's end when its end packet comes
  uint64_t s = env.settings.channels[plain].start;
  for (int i = 0; i < 5; i++) send_both(env, plain, s + 2 * i, 2);
  settle(env);
  send_both(env, plain, s + 10, kEndOfSession, 30);
  settle(env);
  expect(env, env.checker.tracks[plain].ended, "no end record with nothing held");
  expect(env, (status_of(env, plain) & 7) == kModeEnded, "channel %d not ENDED", plain);
  send_packet(env, 0, plain, s + 10, 1);
  send_packet(env, 1, plain, s + 10, kHeartbeat);
  settle(env);

  // packets held: the end waits for the gap report and the held packets
  uint64_t h = env.settings.channels[held].start;
  send_both(env, held, h, 3);
  settle(env);
  send_both(env, held, h + 5, 2);
  send_packet(env, 0, held, h + 7, kEndOfSession);
  send_packet(env, 1, held, h + 7, kEndOfSession, env.cycle() + 150);
  settle(env, 600);
  const auto& history = env.checker.history[held];
  bool order = history.size() == 4 && history[1].type == fr::kRecordGap && history[1].seq == h + 3 &&
               history[2].type == fr::kRecordData && history[2].seq == h + 5 && history[3].type == fr::kRecordEnd &&
               history[3].seq == h + 7;
  expect(env, order, "records of the held channel: data, gap at %llu, data at %llu and end at %llu expected",
         static_cast<unsigned long long>(h + 3), static_cast<unsigned long long>(h + 5),
         static_cast<unsigned long long>(h + 7));

  // armed again at a lower start
  env.disable(plain);
  env.step(20);
  env.settings.channels[plain].start = s;
  env.enable(plain);
  for (int i = 0; i < 4; i++) send_both(env, plain, s + 3 * i, 3);
  settle(env);
  send_both(env, plain, s + 12, kEndOfSession, 150);
  settle(env);
  expect(env, env.checker.tracks[plain].ended && env.checker.tracks[plain].e == s + 12,
         "second session of channel %d not ended at %llu", plain, static_cast<unsigned long long>(s + 12));
  env.finish();
  note(env, "end records with nothing held, after a gap and held packets, and after arming again");
}

// turned off with packets held, then armed again with a lower E
FEED_TEST(t_off_rearm, 400000) {
  env.settings.skew_window = 300;
  env.settings.retx_timeout = 200000;
  env.settings.retx_retries = 0;
  env.start();
  const int channel = 12;
  env.enable(channel, false, true);
  env.server.policy.silent = true;
  env.accounting.channels_static = false;
  env.accounting.model_counters = true;
  no_drops(env);
  env.accounting.zero.erase(std::remove_if(env.accounting.zero.begin(), env.accounting.zero.end(),
                                           [](int k) { return k % kLineCounters == kDrain; }),
                            env.accounting.zero.end());

  const uint64_t s = env.settings.channels[channel].start;
  const int held = 40;
  auto hold = [&](uint64_t e) {
    send_both(env, channel, e, 2);
    for (int i = 0; i < held; i++) {
      send_packet(env, 0, channel, e + 3 + i, 1);
      send_packet(env, 1, channel, e + 3 + i, 1);
    }
    settle(env, 300);
  };

  // off after the gap was requested, then armed once idle
  hold(s);
  uint32_t status = status_of(env, channel);
  expect(env, (status & 7) == kModeRecover && (status >> 16 & 0x7ff) == 2 * held,
         "before turning off: mode %s with %u held cells, expected RECOVER with %d", mode_name(status & 7),
         status >> 16 & 0x7ff, 2 * held);
  env.disable(channel);
  env.step(4);
  status = status_of(env, channel);
  bool draining = status & (1u << 4);
  env.step(200);
  status = status_of(env, channel);
  expect(env, (status & 7) == kModeOff && !(status & (1u << 4)) && (status >> 16 & 0x7ff) == 0,
         "after turning off: CH_STATUS 0x%08x", status);
  expect(env, (env.apb_read(kRegIrqStatus) >> kIrqDrained) & 1, "DRAINED not set");
  uint64_t drained = counter_now(env, line_counter(0, kDrain)) + counter_now(env, line_counter(1, kDrain));
  expect(env, drained == 2 * held, "DRAIN %llu, expected %d", static_cast<unsigned long long>(drained), 2 * held);
  send_packet(env, 0, channel, s + 3 + held, 1);
  settle(env);

  env.settings.channels[channel].start = s;
  env.enable(channel, false, true);
  env.server.policy.silent = false;
  env.server.forget(channel);
  send_both(env, channel, s, 4);
  settle(env);
  expect(env, env.checker.tracks[channel].e == s + 4, "armed again at %llu: records end at %llu",
         static_cast<unsigned long long>(s), static_cast<unsigned long long>(env.checker.tracks[channel].e));

  // off and on in back-to-back writes while the held packets drain
  env.server.policy.silent = true;
  hold(s + 4);
  env.apb_write(channel_reg(channel, kChStartLo), static_cast<uint32_t>(s + 1));
  env.apb_write(channel_reg(channel, kChStartHi), static_cast<uint32_t>((s + 1) >> 32));
  env.settings.channels[channel].start = s + 1;
  env.settings.channels[channel].enable = false;
  env.write_ctrl(channel);
  env.settings.channels[channel].enable = true;
  env.write_ctrl(channel);
  status = status_of(env, channel);
  bool waited = (status & 7) == kModeOff;
  env.checker.arm(channel, s + 1, env.settings.channels[channel].session);
  env.step(200);
  status = status_of(env, channel);
  expect(env, (status & 7) == kModeRun, "armed after the drain: mode %s", mode_name(status & 7));
  env.server.policy.silent = false;
  env.server.forget(channel);
  send_both(env, channel, s + 1, 3);
  settle(env);
  expect(env, env.checker.tracks[channel].e == s + 4, "armed again at %llu: records end at %llu",
         static_cast<unsigned long long>(s + 1), static_cast<unsigned long long>(env.checker.tracks[channel].e));
  env.finish();
  note(env, "%d held packets a line drained twice (draining seen %d, arming waited %d)", held, draining, waited);
}

// a learned session, a programmed one, and frames of other sessions
FEED_TEST(t_session, 400000) {
  env.settings.skew_window = 200;
  env.start();
  const int learned = 13;
  const int programmed = 14;
  const int asking = 15;
  const int heartbeat_first = 16;
  env.server.policy.latency = 200;
  no_drops(env);

  // learned from the first packet, then frames of the programmed session are another session's
  fr::Session first = fr::session_bytes("LEARNED001");
  const uint64_t x = 77000;
  env.enable(learned, true);
  env.checker.arm(learned, x, first);
  env.step(8);
  uint32_t armed = status_of(env, learned);
  expect(env, (armed & 7) == kModeArmed, "learning channel in mode %s, expected ARMED", mode_name(armed & 7));
  send_both(env, learned, x, 2);
  settle(env);
  uint32_t status = status_of(env, learned);
  expect(env, (status & 7) == kModeRun && (status & (1u << 5)), "after the first packet: CH_STATUS 0x%08x", status);
  expect(env, env.channel_e(learned) == x + 2, "E of the learning channel");
  PacketPlan other;
  other.channel = learned;
  other.seq = x + 2;
  other.count = 2;
  other.session = env.settings.channels[learned].session;
  env.send(0, other);
  env.send(1, other);
  send_both(env, learned, x + 2, 3);
  settle(env);

  // programmed session with some frames of another
  env.enable(programmed);
  uint64_t p = env.settings.channels[programmed].start;
  for (int i = 0; i < 10; i++) {
    PacketPlan plan;
    plan.channel = programmed;
    plan.seq = p;
    plan.count = 2;
    plan.session = env.settings.channels[programmed].session;
    if (i % 3 == 1) plan.fault = fr::Fault::wrong_session;
    env.send(0, plan);
    plan.fault = fr::Fault::none;
    env.send(1, plan, (env.cycle() + 20) * kWireUnit);
    p += 2;
    settle(env, 20);
  }

  // a learned session in request frames
  fr::Session second = fr::session_bytes("LEARNED002");
  env.enable(asking, true, true);
  uint64_t y = 500;
  env.checker.arm(asking, y, second);
  send_both(env, asking, y, 1);
  settle(env);
  send_both(env, asking, y + 2, 1);
  settle(env, 500);
  expect(env, !env.server.seen.empty(), "no request of the learning channel");

  // a heartbeat first sets E
  env.enable(heartbeat_first, true);
  uint64_t z = 123456789;
  env.checker.arm(heartbeat_first, z, second);
  send_both(env, heartbeat_first, z, kHeartbeat);
  settle(env);
  expect(env, env.channel_e(heartbeat_first) == z, "E after a first heartbeat");
  send_both(env, heartbeat_first, z, 2);
  settle(env);
  env.finish();
  note(env, "sessions learned from data and from a heartbeat, requests with a learned session, other sessions counted");
}

// the hold store of line A fills while line B trails far behind
FEED_TEST(t_hold_full, 400000) {
  env.settings.skew_window = 65535;
  env.start();
  const int channel = 17;
  const int alone = 18;
  env.streams.shapes[channel] = {20, 20};
  env.streams.shapes[alone] = {20, 20};
  env.enable(channel);
  env.enable(alone);
  env.checker.allow_gaps = true;

  // line A loses the first packet and sends 200 more before line B brings it
  const int packets = 200;
  uint64_t s = env.settings.channels[channel].start;
  uint64_t begin = env.cycle() + 4;
  for (int i = 1; i <= packets; i++) send_packet(env, 0, channel, s + i, 1, begin);
  for (int i = 0; i <= packets; i++) send_packet(env, 1, channel, s + i, 1, begin + 1500);
  settle(env, 400);
  uint64_t overflow = counter_now(env, line_counter(0, kOvfHold));
  expect(env, overflow == packets - kHoldDescriptors, "OVF_HOLD_A %llu, expected %d",
         static_cast<unsigned long long>(overflow), packets - kHoldDescriptors);
  expect(env, env.checker.tracks[channel].e == s + packets + 1 && env.checker.tracks[channel].gaps == 0,
         "records of channel %d end at %llu with %llu gaps", channel,
         static_cast<unsigned long long>(env.checker.tracks[channel].e),
         static_cast<unsigned long long>(env.checker.tracks[channel].gaps));

  // line A alone: the drops become a gap after the window
  env.settings.skew_window = 3000;
  env.program_globals();
  uint64_t a = env.settings.channels[alone].start;
  for (int i = 1; i <= packets; i++) send_packet(env, 0, alone, a + i, 1);
  settle(env, 8000);
  const auto& history = env.checker.history[alone];
  bool shape = history.size() == kHoldDescriptors + 2 && history.front().type == fr::kRecordGap &&
               history.front().lost_count == 1 && history.back().type == fr::kRecordGap &&
               history.back().seq == a + kHoldDescriptors + 1 && history.back().lost_count == packets - kHoldDescriptors;
  expect(env, shape, "channel %d: %zu records, expected a gap, %d data records and a gap of the %d dropped", alone,
         history.size(), kHoldDescriptors, packets - kHoldDescriptors);

  // past the channel's hold limit the gap is reported within 256 cycles of the packet's arrival
  const int limited = 22;
  const int limit = 10;
  env.settings.skew_window = 65535;
  env.program_globals();
  env.streams.shapes[limited] = {20, 20};
  env.settings.channels[limited].hold_limit = limit;
  env.enable(limited);
  uint64_t l = env.settings.channels[limited].start;
  int over = -1;
  for (int i = 1; i <= 2 * limit; i++) {
    int tag = send_packet(env, 0, limited, l + i, 1, env.cycle() + 20 * static_cast<uint64_t>(i));
    if (i == limit + 1) over = tag;
  }
  settle(env, 400);
  uint64_t reported = record_at(env, limited, l, fr::kRecordGap);
  uint64_t arrival = env.frames[over].last_cycle;
  expect(env, reported > arrival && reported - arrival <= 256,
         "gap of the hold limit reported at %llu, the packet past the limit arrived at %llu",
         static_cast<unsigned long long>(reported), static_cast<unsigned long long>(arrival));
  env.finish();
  note(env, "%d packets ahead of a gap on line A: %d held, %d dropped as OVF_HOLD, twice; hold limit gap %llu cycles after the packet past it",
       packets, kHoldDescriptors, packets - kHoldDescriptors,
       static_cast<unsigned long long>(reported > arrival ? reported - arrival : 0));
}

// one channel held in a gap fills bank A with packets of odd and even cell counts while
// another channel flows through it with 3-cell frames
FEED_TEST(t_subbank_full, 600000) {
  env.settings.skew_window = 65535;
  env.start();
  const int held = 19;
  const int flowing = 20;
  env.streams.shapes[held] = {60, 60};
  env.streams.shapes[flowing] = {60, 60};
  env.enable(held);
  env.enable(flowing);
  env.checker.allow_gaps = false;
  env.accounting.model_counters = false;
  env.accounting.model_records = false;

  uint64_t h = env.settings.channels[held].start;
  uint64_t f = env.settings.channels[flowing].start;
  const uint64_t trail = 9000;
  uint64_t begin = env.cycle() + 4;
  std::vector<PacketPlan> a;
  std::vector<PacketPlan> b;
  uint64_t hseq = h;
  for (int i = 0; i < 240; i++) {
    PacketPlan plan;
    plan.channel = held;
    plan.seq = hseq;
    plan.count = static_cast<uint16_t>(env.rng.range(5, 8));
    hseq += plan.count;
    b.push_back(plan);
    if (i > 0) a.push_back(plan);
    PacketPlan flow;
    flow.channel = flowing;
    flow.seq = f;
    flow.count = 3;
    f += 3;
    a.push_back(flow);
    b.push_back(flow);
  }
  for (const auto& plan : a) env.send(0, plan, begin * kWireUnit);
  for (const auto& plan : b) env.send(1, plan, (begin + trail) * kWireUnit);
  settle(env, 400, 400000);
  env.finish();

  uint64_t cells = env.last_counters[line_counter(0, kOvfCells)];
  uint64_t holds = env.last_counters[line_counter(0, kOvfHold)];
  expect(env, cells > 0, "bank A never ran out of cells");
  expect(env, env.checker.tracks[held].e == hseq && env.checker.tracks[flowing].e == f,
         "records end at %llu and %llu", static_cast<unsigned long long>(env.checker.tracks[held].e),
         static_cast<unsigned long long>(env.checker.tracks[flowing].e));
  note(env, "bank A full of held 5 to 8 cell packets: %llu frames dropped as OVF_CELLS and %llu as OVF_HOLD, every payload intact",
       static_cast<unsigned long long>(cells), static_cast<unsigned long long>(holds));
}

// a re-examination pending behind other channels while both lines pass E
FEED_TEST(t_fr3, 1500000) {
  env.settings.skew_window = 300;
  env.start();
  const int channel = 21;
  std::vector<int> others;
  for (int c = 0; c < 16; c++) others.push_back(c);
  for (int c : others) env.enable(c);
  env.enable(channel);
  env.checker.allow_gaps = false;
  env.accounting.model_counters = false;
  env.accounting.model_records = false;
  no_drops(env);

  TrafficConfig config;
  config.channels = others;
  config.packets = sized(env, 6000, 60000);
  config.min_messages = 1;
  config.max_messages = 2;
  config.loss_a = 2;
  config.loss_b = 2;
  config.skew = 3;
  Traffic traffic(env, config);

  // the pattern goes in between the feed's frames at exact times, as answers do
  auto inject = [&](int line, uint64_t seq, uint64_t at) {
    PacketPlan plan;
    plan.channel = channel;
    plan.seq = seq;
    plan.count = 1;
    env.send(line, plan, at * kWireUnit, true);
  };
  uint64_t e = env.settings.channels[channel].start;
  int rounds = 0;
  while (!traffic.done()) {
    if (traffic.generated < config.packets && traffic.generated > 100) {
      uint64_t t = env.cycle() + 10;
      uint64_t delta = env.rng.below(24);
      inject(0, e + 1, t);
      inject(0, e + 2, t);
      inject(1, e, t + delta);
      inject(1, e + 1, t + delta);
      inject(1, e + 3, t + delta);
      inject(0, e + 3, t + delta + 40);
      e += 4;
      rounds++;
    }
    traffic.step(200 + env.rng.below(100));
  }
  env.finish();
  expect(env, env.checker.tracks[channel].e == e, "channel %d records end at %llu, expected %llu", channel,
         static_cast<unsigned long long>(env.checker.tracks[channel].e), static_cast<unsigned long long>(e));
  all_delivered(env, traffic);
  note(env, "%d rounds of the FR3 pattern against %llu packets of 16 other channels", rounds,
       static_cast<unsigned long long>(traffic.generated));
}

// records stalled while both lines run at the input contract
FEED_TEST(t_rec_stall, 2000000) {
  env.start();
  std::vector<int> channels;
  for (int c = 0; c < kNumChannels; c++) {
    env.enable(c, false, c % 3 == 0);
    channels.push_back(c);
  }
  env.server.policy.latency = 1500;
  env.accounting.model_counters = false;
  env.accounting.model_records = false;
  uint64_t now = env.cycle();
  env.records.stalls.push_back({now + 5000, now + 25000});
  env.records.stalls.push_back({now + 40000, now + 60000});

  TrafficConfig config;
  config.channels = channels;
  config.packets = sized(env, 5000, 40000);
  config.loss_a = 0.2;
  config.loss_b = 0.2;
  config.skew = 100;
  Traffic traffic(env, config);
  traffic.run(config.packets * 80);
  env.finish();

  uint64_t overflow = 0;
  for (int l = 0; l < kNumLines; l++) overflow += env.last_counters[line_counter(l, kOvfCells)] + env.last_counters[line_counter(l, kOvfHold)];
  expect(env, env.last_counters[global_counter(kSeqStall)] > 0, "SEQ_STALL stayed 0 through two stalls");
  note(env, "two 20,000-cycle stalls at the input contract: %llu frames dropped for want of room, %llu gap records, SEQ_STALL %llu",
       static_cast<unsigned long long>(overflow), static_cast<unsigned long long>(env.checker.gap_records),
       static_cast<unsigned long long>(env.last_counters[global_counter(kSeqStall)]));
}

}  // namespace feedtb
