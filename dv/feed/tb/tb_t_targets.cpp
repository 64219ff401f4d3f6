#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

namespace {

std::vector<int> every_channel() {
  std::vector<int> channels;
  for (int c = 0; c < kNumChannels; c++) channels.push_back(c);
  return channels;
}

uint64_t drops(const Counters& counters) {
  uint64_t total = 0;
  for (int l = 0; l < kNumLines; l++) {
    for (int i : {kOvfCells, kOvfHold, kDrain}) total += counters[line_counter(l, i)];
  }
  return total;
}

}  // namespace

// losses on both lines recovered from the server; seeds other than 1 have a server that loses
// requests and answers, cuts answers short and splits them, and then gaps may be reported
FEED_TEST(t_retx, 4000000) {
  bool lossy = env.options().seed != 1;
  if (lossy) env.settings.retx_retries = 4;
  env.start();
  for (int c = 0; c < kNumChannels; c++) env.enable(c, false, true);
  env.checker.allow_gaps = lossy;
  no_drops(env);
  env.server.policy.latency = 2000;
  if (lossy) {
    env.server.policy.lose_request = 10;
    env.server.policy.lose_answer = 10;
    env.server.policy.partial = 20;
    env.server.policy.split = 2;
  }

  TrafficConfig config;
  config.channels = every_channel();
  config.packets = sized(env, 24000, 200000);
  config.rate_percent = 50;
  config.loss_both = 0.05;
  config.loss_a = 0.1;
  config.skew = 40;
  Traffic traffic(env, config);
  traffic.run(config.packets * 120);
  env.finish();
  if (!lossy) all_delivered(env, traffic);

  // a request leaves within 16 cycles of its gap becoming definite, and the arrival that made
  // it definite takes up to the 8 cycles of the latency target to reach the sequencer
  const uint64_t allowed = 16 + 8;
  uint64_t worst = 0;
  uint64_t measured = 0;
  for (const GapTimes& gap : gap_times(env, traffic)) {
    if (!gap.opened) continue;
    uint64_t request = 0;
    for (const RequestSeen& seen : env.server.seen) {
      if (seen.channel == gap.channel && seen.first == gap.seq && seen.cycle >= gap.open) {
        request = seen.cycle;
        break;
      }
    }
    if (!request) {
      if (record_at(env, gap.channel, gap.seq, fr::kRecordData) && lossy) continue;
      env.log.error(env.cycle(), "test", "no request for the gap at %llu of channel %d",
                    static_cast<unsigned long long>(gap.seq), gap.channel);
      continue;
    }
    uint64_t delay = request > gap.definite ? request - gap.definite : 0;
    worst = std::max(worst, delay);
    measured++;
    if (delay > allowed)
      env.log.error(env.cycle(), "test", "request for channel %d at %llu left %llu cycles after its gap was definite",
                    gap.channel, static_cast<unsigned long long>(gap.seq), static_cast<unsigned long long>(delay));
  }
  expect(env, lossy || env.checker.retx_records >= traffic.common.size(), "%llu retransmissions forwarded for %zu common losses",
         static_cast<unsigned long long>(env.checker.retx_records), traffic.common.size());
  note(env, "%s server, %llu packets a line, %llu lost on both, %llu on A, %llu requests, %llu retransmitted records, %llu gap records, worst request %llu cycles after the gap was definite at the input (%llu measured)",
       lossy ? "lossy" : "reliable", static_cast<unsigned long long>(config.packets), static_cast<unsigned long long>(traffic.lost_both),
       static_cast<unsigned long long>(traffic.lost_a), static_cast<unsigned long long>(env.server.seen.size()),
       static_cast<unsigned long long>(env.checker.retx_records),
       static_cast<unsigned long long>(env.checker.gap_records), static_cast<unsigned long long>(worst),
       static_cast<unsigned long long>(measured));
}

// a silent server: every gap is reported within the bound and delivery goes on
FEED_TEST(t_bounded_loss, 2000000) {
  env.settings.skew_window = 300;
  env.settings.retx_timeout = 1000;
  env.settings.retx_retries = 2;
  env.start();
  for (int c = 0; c < kNumChannels; c++) env.enable(c, false, c % 4 != 0);
  env.server.policy.silent = true;
  no_drops(env);

  TrafficConfig config;
  config.channels = every_channel();
  config.packets = sized(env, 4000, 100000);
  config.rate_percent = 60;
  config.loss_both = 1;
  config.loss_a = 0.5;
  config.loss_b = 0.5;
  config.skew = 120;
  config.drift = 60;
  Traffic traffic(env, config);
  traffic.run(config.packets * 100);
  env.finish();

  const uint64_t bound = env.settings.gap_bound();
  uint64_t worst = 0;
  uint64_t measured = 0;
  for (const GapTimes& gap : gap_times(env, traffic)) {
    if (!gap.opened || !gap.reached) continue;
    uint64_t reported = record_at(env, gap.channel, gap.seq, fr::kRecordGap);
    if (!reported) {
      if (record_at(env, gap.channel, gap.seq, fr::kRecordData) == 0)
        env.log.error(env.cycle(), "test", "no record starts at the gap %llu of channel %d",
                      static_cast<unsigned long long>(gap.seq), gap.channel);
      continue;
    }
    uint64_t life = reported > gap.open ? reported - gap.open : 0;
    worst = std::max(worst, life);
    measured++;
    if (life > bound)
      env.log.error(env.cycle(), "test", "gap at %llu of channel %d reported %llu cycles after it opened, bound %llu",
                    static_cast<unsigned long long>(gap.seq), gap.channel, static_cast<unsigned long long>(life),
                    static_cast<unsigned long long>(bound));
  }

  // delivery goes on: the messages after every gap are delivered
  for (int c : config.channels) {
    if (env.checker.tracks[c].e != traffic.next[c])
      env.log.error(env.cycle(), "test", "channel %d records end at %llu, the exchange sent up to %llu", c,
                    static_cast<unsigned long long>(env.checker.tracks[c].e),
                    static_cast<unsigned long long>(traffic.next[c]));
  }
  note(env, "%llu gaps (%llu lost on both lines), %llu messages lost, worst gap life %llu cycles, bound %llu (%llu measured)",
       static_cast<unsigned long long>(env.checker.gap_records), static_cast<unsigned long long>(traffic.lost_both),
       static_cast<unsigned long long>(env.checker.lost_messages), static_cast<unsigned long long>(worst),
       static_cast<unsigned long long>(bound), static_cast<unsigned long long>(measured));
}

// one faulty copy in each error class per 100 packets at the input contract
FEED_TEST(t_errors, 1000000) {
  env.start();
  for (int c = 0; c < kNumChannels; c++) env.enable(c);
  env.checker.allow_gaps = false;
  no_drops(env);

  TrafficConfig config;
  config.channels = every_channel();
  config.packets = sized(env, 6000, 200000);
  config.fault_percent = 1;
  config.loss_a = 0.1;
  config.loss_b = 0.1;
  config.skew = 150;
  config.shapes = true;
  Traffic traffic(env, config);
  traffic.run(config.packets * 60);
  env.finish();
  all_delivered(env, traffic);

  uint64_t faulty = 0;
  for (int l = 0; l < kNumLines; l++) {
    for (int i = kErrTuser; i <= kErrSession; i++) faulty += env.last_counters[line_counter(l, i)];
  }
  expect(env, faulty == traffic.faulty[0] + traffic.faulty[1], "%llu frames counted in ERR_*, %llu faulty frames sent",
         static_cast<unsigned long long>(faulty), static_cast<unsigned long long>(traffic.faulty[0] + traffic.faulty[1]));
  note(env, "%llu packets a line, %llu faulty frames on A and %llu on B, all counted by class, none forwarded",
       static_cast<unsigned long long>(config.packets), static_cast<unsigned long long>(traffic.faulty[0]),
       static_cast<unsigned long long>(traffic.faulty[1]));
}

// records ready half the time, then stalled for 10,000 cycles
FEED_TEST(t_backpressure, 2000000) {
  env.start();
  for (int c = 0; c < kNumChannels; c++) env.enable(c, false, c % 2 == 0);
  env.accounting.model_counters = false;
  env.accounting.model_records = false;
  env.records.ready_percent = 50;
  uint64_t stall = env.cycle() + 30000;
  env.records.stalls.push_back({stall, stall + 10000});

  TrafficConfig config;
  config.channels = every_channel();
  config.packets = sized(env, 5000, 50000);
  config.loss_a = 0.1;
  config.loss_b = 0.1;
  config.skew = 80;
  Traffic traffic(env, config);
  traffic.run(config.packets * 80);
  env.finish();

  uint64_t dropped = drops(env.last_counters);
  expect(env, env.last_counters[global_counter(kRecStall)] >= 10000, "REC_STALL %llu",
         static_cast<unsigned long long>(env.last_counters[global_counter(kRecStall)]));
  note(env, "%llu packets a line, %llu frames dropped, %llu gap records, %llu messages lost, %llu stall cycles",
       static_cast<unsigned long long>(config.packets), static_cast<unsigned long long>(dropped),
       static_cast<unsigned long long>(env.checker.gap_records), static_cast<unsigned long long>(env.checker.lost_messages),
       static_cast<unsigned long long>(env.records.stall_cycles()));
}

}  // namespace feedtb
