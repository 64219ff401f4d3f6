#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

FEED_TEST(t_smoke, 200000) {
  env.start();
  env.enable(0);
  env.checker.allow_gaps = false;
  no_drops(env);

  TrafficConfig config;
  config.channels = {0};
  config.packets = 24;
  config.min_messages = 1;
  config.max_messages = 4;
  config.rate_percent = 50;
  config.skew = 30;
  Traffic traffic(env, config);
  traffic.run(100000);
  env.finish();
  all_delivered(env, traffic);

  // line A leads by 30 cycles, so its copies are forwarded and line B's are duplicates
  expect(env, env.last_counters[line_counter(0, kRecord)] == config.packets, "RECORD_A %llu",
         static_cast<unsigned long long>(env.last_counters[line_counter(0, kRecord)]));
  expect(env, env.last_counters[line_counter(1, kDuplicate)] == config.packets, "DUPLICATE_B %llu",
         static_cast<unsigned long long>(env.last_counters[line_counter(1, kDuplicate)]));
  note(env, "%llu packets, %llu messages", static_cast<unsigned long long>(traffic.generated),
       static_cast<unsigned long long>(traffic.messages));
}

FEED_TEST(t_data_path, 2000000) {
  env.start();
  for (int c = 0; c < kNumChannels; c++) env.enable(c);
  env.checker.allow_gaps = false;
  no_drops(env);

  TrafficConfig config;
  for (int c = 0; c < kNumChannels; c++) config.channels.push_back(c);
  config.packets = 3000;
  config.rate_percent = 80;
  config.skew = 60;
  config.drift = 40;
  config.heartbeat_percent = 3;
  config.shapes = true;
  Traffic traffic(env, config);
  env.lines[0].gap_percent = 10;
  env.lines[1].gap_percent = 10;
  traffic.run(1500000);
  env.finish();
  all_delivered(env, traffic);
  note(env, "%llu packets, %llu messages, %llu data records", static_cast<unsigned long long>(traffic.generated),
       static_cast<unsigned long long>(traffic.messages), static_cast<unsigned long long>(env.checker.data_records));
}

// in-order packets one at a time, on either line, of every size and header shape
FEED_TEST(t_latency, 400000) {
  env.start();
  env.enable(3);
  env.checker.allow_gaps = false;
  env.checker.keep_latencies = true;
  no_drops(env);

  uint64_t seq = env.settings.channels[3].start;
  const int packets = 400;
  for (int i = 0; i < packets; i++) {
    PacketPlan plan;
    plan.channel = 3;
    plan.seq = seq;
    int want = i % 40 == 0 ? 0xfffe : env.rng.range(1, 20);
    if (i % 3 == 1) {
      plan.vlan = static_cast<uint16_t>(i);
      plan.ihl = static_cast<uint8_t>(5 + i % 11);
      plan.padding = static_cast<size_t>(i % 17);
    }
    plan.count = env.streams.fit(3, seq, want, max_payload(plan.ihl));
    seq += plan.count;
    env.send(i % 2, plan, env.cycle() * kWireUnit);
    uint64_t records = env.checker.data_records;
    env.run_until([&] { return env.checker.data_records > records; }, 2000, "record of an in-order packet");
    env.step(40);
  }
  env.finish();

  uint64_t over = 0;
  for (uint64_t latency : env.checker.latencies) over += latency > 8;
  expect(env, env.checker.latency_count == packets, "%llu latencies measured",
         static_cast<unsigned long long>(env.checker.latency_count));
  expect(env, over == 0, "%llu of %d headers left more than 8 cycles after the last input beat",
         static_cast<unsigned long long>(over), packets);
  note(env, "latency worst %llu cycles, mean %.2f (target 8)", static_cast<unsigned long long>(env.checker.latency_worst),
       env.checker.latency_count ? static_cast<double>(env.checker.latency_sum) / env.checker.latency_count : 0.0);
}

// both lines at the input contract, B a copy of A with a fixed skew, independent losses
FEED_TEST(t_line_rate, 400000) {
  int64_t skew = env.options().seed == 1 ? 425 : env.options().seed == 2 ? 0 : env.rng.range(0, 425);
  env.start();
  for (int c = 0; c < kNumChannels; c++) env.enable(c);
  env.checker.allow_gaps = false;
  env.accounting.model_lines_free = skew < 16;
  no_drops(env);

  TrafficConfig config;
  for (int c = 0; c < kNumChannels; c++) config.channels.push_back(c);
  config.packets = sized(env, 5000, 200000);
  config.loss_a = 0.1;
  config.loss_b = 0.1;
  config.skew = skew;
  Traffic traffic(env, config);
  uint64_t begin = env.cycle();
  traffic.run(config.packets * 60);
  uint64_t span = env.cycle() - begin;
  env.finish();
  all_delivered(env, traffic);

  uint64_t frames = env.ledger.line[0][kFrames] + env.ledger.line[1][kFrames];
  note(env, "skew %lld, %llu packets a line (%llu lost on A, %llu on B), %llu frames in %llu cycles (%.3f a cycle), %llu gap records, %llu drops",
       static_cast<long long>(skew), static_cast<unsigned long long>(config.packets),
       static_cast<unsigned long long>(traffic.lost_a), static_cast<unsigned long long>(traffic.lost_b),
       static_cast<unsigned long long>(frames), static_cast<unsigned long long>(span),
       span ? static_cast<double>(frames) / static_cast<double>(span) : 0.0,
       static_cast<unsigned long long>(env.checker.gap_records),
       static_cast<unsigned long long>(env.last_counters[line_counter(0, kOvfCells)] + env.last_counters[line_counter(1, kOvfCells)] +
                                       env.last_counters[line_counter(0, kOvfHold)] + env.last_counters[line_counter(1, kOvfHold)]));
}

}  // namespace feedtb
