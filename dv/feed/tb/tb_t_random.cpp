#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

// a random mix of settings, traffic, server behaviour and record back-pressure
FEED_TEST(t_random, 4000000) {
  Rng& rng = env.rng;
  Settings& settings = env.settings;
  settings.skew_window = static_cast<uint16_t>(rng.range(100, 1200));
  settings.retx_timeout = static_cast<uint32_t>(rng.range(500, 6000));
  settings.retx_retries = rng.range(0, 3);
  settings.retx_max_count = rng.below(8) ? rng.range(1, 100) : 0;
  settings.irq_enable = static_cast<uint32_t>(rng.below(32));
  env.start();

  TrafficConfig config;
  int channels = rng.below(3) ? rng.range(1, kNumChannels) : kNumChannels;
  int learning = 0;
  int asking = 0;
  for (int c = 0; c < kNumChannels; c++) {
    if (static_cast<int>(config.channels.size()) >= channels || rng.below(kNumChannels - c) >= static_cast<uint64_t>(channels - config.channels.size()))
      continue;
    config.channels.push_back(c);
    if (rng.below(6) == 0) settings.channels[c].hold_limit = static_cast<uint16_t>(rng.range(8, 200));
    if (rng.below(3) == 0) env.streams.shapes[c] = {static_cast<int>(rng.range(20, 200)), static_cast<int>(rng.range(200, 700))};
    bool learn = rng.below(5) == 0;
    bool retx = rng.below(2) == 0;
    learning += learn;
    asking += retx;
    env.enable(c, learn, retx);
  }
  config.packets = sized(env, static_cast<uint64_t>(rng.range(2000, 5000)), 60000);
  config.rate_percent = rng.range(30, 100);
  config.max_messages = rng.below(4) ? 20 : 200;
  double loss = rng.below(4) == 0 ? 0 : rng.range(1, 10) / 10.0;
  config.loss_a = loss;
  config.loss_b = rng.below(2) ? loss : 0;
  config.loss_both = rng.below(3) ? loss / 2 : 0;
  config.skew = rng.range(-300, 300);
  config.drift = rng.below(2) ? rng.range(0, 100) : 0;
  config.heartbeat_percent = rng.below(2) ? rng.range(0, 5) : 0;
  config.shapes = rng.below(2);
  config.fault_percent = rng.below(3) ? 0 : 0.5;

  ServerPolicy& server = env.server.policy;
  server.latency = static_cast<uint64_t>(rng.range(200, 4000));
  server.lose_request = rng.below(3) ? 0 : rng.range(0, 20);
  server.lose_answer = rng.below(3) ? 0 : rng.range(0, 20);
  server.partial = rng.below(3) ? 0 : rng.range(0, 30);
  server.split = rng.below(2) ? 0 : rng.range(1, 5);
  server.line = rng.range(-1, 1);

  bool pressure = rng.below(3) == 0;
  if (pressure) {
    env.records.ready_percent = rng.range(40, 95);
    uint64_t at = env.cycle() + rng.below(40000);
    env.records.stalls.push_back({at, at + rng.range(1000, 12000)});
  }
  if (rng.below(3) == 0) env.requests.ready_percent = rng.range(20, 90);
  for (auto& line : env.lines) line.gap_percent = rng.below(3) ? 0 : rng.range(1, 20);
  env.accounting.model_unless_overflow = true;
  if (pressure) {
    env.accounting.model_counters = false;
    env.accounting.model_records = false;
  }

  Traffic traffic(env, config);
  traffic.run(config.packets * 400);
  bool ended = rng.below(3) == 0;
  if (ended) {
    // a copy matched just before its channel ended may be counted either way
    env.accounting.channels_static = false;
    env.accounting.model_counters = false;
    traffic.end_sessions();
    traffic.run(200000);
  }
  env.finish();
  if (ended) {
    for (int c : config.channels) {
      if (!env.checker.tracks[c].ended) env.log.error(env.cycle(), "test", "channel %d sent no end record", c);
    }
  }
  note(env, "%d channels (%d learning, %d asking), %llu packets at %d%%, losses %.2f/%.2f/%.2f%%, skew %lld+-%lld, %s, %llu data, %llu gap and %llu end records, %llu requests",
       channels, learning, asking, static_cast<unsigned long long>(config.packets), config.rate_percent, config.loss_a,
       config.loss_b, config.loss_both, static_cast<long long>(config.skew), static_cast<long long>(config.drift),
       pressure ? "records back-pressured" : "records ready", static_cast<unsigned long long>(env.checker.data_records),
       static_cast<unsigned long long>(env.checker.gap_records), static_cast<unsigned long long>(env.checker.end_records),
       static_cast<unsigned long long>(env.server.seen.size()));
}

}  // namespace feedtb
