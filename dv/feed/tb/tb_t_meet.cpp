#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

namespace {

uint16_t some_count(Env& env, int channel, uint64_t seq, int most = 20) {
  return env.streams.fit(channel, seq, env.rng.range(1, most), max_payload(5));
}

uint64_t counter_sum(const Counters& counters, int index) {
  return counters[line_counter(0, index)] + counters[line_counter(1, index)];
}

}  // namespace

// both copies of a packet end in the same cycle
FEED_TEST(t_same_cycle, 400000) {
  env.start();
  env.enable(0);
  env.enable(1);
  env.checker.allow_gaps = false;
  env.accounting.model_lines_free = true;
  no_drops(env);

  const int rounds = 300;
  uint64_t seq[2] = {env.settings.channels[0].start, env.settings.channels[1].start};
  std::vector<std::pair<int, int>> pairs;
  for (int i = 0; i < rounds; i++) {
    int channel = i % 5 == 4 ? 1 : 0;
    uint16_t count = some_count(env, channel, seq[channel]);
    uint64_t at = env.cycle() + 2;
    int a = send_packet(env, 0, channel, seq[channel], count, at);
    int b = send_packet(env, 1, channel, seq[channel], count, at);
    pairs.push_back({a, b});
    seq[channel] += count;
    // every third round goes back to back, the rest after the block has gone idle
    if (i % 3 != 0) settle(env, env.rng.below(20));
  }
  env.finish();

  int same = 0;
  for (auto [a, b] : pairs) same += env.frames[a].last_cycle == env.frames[b].last_cycle;
  expect(env, same == rounds, "%d of %d pairs ended in the same cycle", same, rounds);
  const Counters& counters = env.last_counters;
  expect(env, counter_sum(counters, kRecord) == rounds && counter_sum(counters, kDuplicate) == rounds,
         "RECORD %llu and DUPLICATE %llu for %d pairs", static_cast<unsigned long long>(counter_sum(counters, kRecord)),
         static_cast<unsigned long long>(counter_sum(counters, kDuplicate)), rounds);
  note(env, "%d pairs ending in one cycle: %llu forwarded from A, %llu from B", rounds,
       static_cast<unsigned long long>(counters[line_counter(0, kRecord)]),
       static_cast<unsigned long long>(counters[line_counter(1, kRecord)]));
}

// the second copy ends 1 to 12 cycles after the first, while the first is being decided
FEED_TEST(t_copy_in_seq, 400000) {
  env.start();
  env.enable(4);
  env.checker.allow_gaps = false;
  no_drops(env);

  uint64_t seq = env.settings.channels[4].start;
  int rounds = 0;
  for (int repeat = 0; repeat < 8; repeat++) {
    for (int delay = 1; delay <= 12; delay++) {
      int first = repeat % 2;
      uint16_t count = some_count(env, 4, seq);
      uint64_t at = env.cycle() + 2;
      send_packet(env, first, 4, seq, count, at);
      send_packet(env, 1 - first, 4, seq, count, at + static_cast<uint64_t>(delay));
      seq += count;
      rounds++;
      settle(env, 20);
    }
  }
  env.finish();
  const Counters& counters = env.last_counters;
  expect(env, counter_sum(counters, kDuplicate) == static_cast<uint64_t>(rounds), "DUPLICATE %llu for %d pairs",
         static_cast<unsigned long long>(counter_sum(counters, kDuplicate)), rounds);
  note(env, "%d pairs 1 to 12 cycles apart, every second copy dropped as a duplicate", rounds);
}

// the lines cut the message stream into different packets, so records skip messages
FEED_TEST(t_skip, 1000000) {
  env.start();
  const int channel = 5;
  env.enable(channel);
  env.checker.allow_gaps = false;
  no_drops(env);

  const uint64_t start = env.settings.channels[channel].start;
  const uint64_t total = 3000;
  const uint64_t per_message = 6 * kWireUnit;
  const uint64_t skew = 300;
  uint64_t base = (env.cycle() + 10) * kWireUnit;
  std::vector<bool> lost_on_a(total, false);
  uint64_t packets[kNumLines] = {0, 0};
  uint64_t dropped[kNumLines] = {0, 0};

  // line A first, then line B never losing a message that line A lost
  for (int l = 0; l < kNumLines; l++) {
    uint64_t seq = 0;
    while (seq < total) {
      uint16_t count = static_cast<uint16_t>(std::min<uint64_t>(total - seq, static_cast<uint64_t>(env.rng.range(1, 8))));
      bool lose = env.rng.percent(3);
      if (l == 0 && lose) {
        for (uint64_t m = seq; m < seq + count; m++) lost_on_a[m] = true;
      }
      if (l == 1) {
        for (uint64_t m = seq; m < seq + count; m++) lose = lose && !lost_on_a[m];
      }
      // the first and last packets of each line go through, so both lines span the stream
      if (seq == 0 || seq + count == total) lose = false;
      if (lose) {
        dropped[l]++;
      } else {
        PacketPlan plan;
        plan.channel = channel;
        plan.seq = start + seq;
        plan.count = count;
        env.send(l, plan, base + (seq + count) * per_message + (l == 1 ? skew * kWireUnit : 0));
        packets[l]++;
      }
      seq += count;
    }
  }
  env.run_until([&] { return env.lines_idle(); }, total * 20, "both lines sent");
  env.finish();

  uint64_t skipped = 0;
  for (const fr::Record& record : env.checker.history[channel]) skipped += record.type == fr::kRecordData && record.skip > 0;
  expect(env, env.checker.tracks[channel].e == start + total, "records end at %llu",
         static_cast<unsigned long long>(env.checker.tracks[channel].e));
  expect(env, skipped > 0, "no record with skip above 0");
  note(env, "%llu and %llu packets on A and B (%llu and %llu lost), %llu records with skip above 0",
       static_cast<unsigned long long>(packets[0]), static_cast<unsigned long long>(packets[1]),
       static_cast<unsigned long long>(dropped[0]), static_cast<unsigned long long>(dropped[1]),
       static_cast<unsigned long long>(skipped));
}

// heartbeats make a line past E
FEED_TEST(t_heartbeat_gap, 400000) {
  env.settings.skew_window = 400;
  env.settings.retx_timeout = 3000;
  env.start();
  const int plain = 2;
  const int asking = 3;
  env.enable(plain);
  env.enable(asking, false, true);
  env.server.policy.latency = 300;
  no_drops(env);

  uint64_t s = env.settings.channels[plain].start;
  send_packet(env, 0, plain, s, 2);
  send_packet(env, 1, plain, s, 2);
  settle(env);

  // both lines past E through heartbeats: the gap is definite at once
  send_packet(env, 0, plain, s + 4, kHeartbeat);
  send_packet(env, 1, plain, s + 4, kHeartbeat, env.cycle() + 20);
  settle(env);
  uint64_t both = env.frames.back().last_cycle;
  uint64_t reported = record_at(env, plain, s + 2, fr::kRecordGap);
  expect(env, reported && reported - both < 40, "gap at %llu reported at %llu, both lines past E at %llu",
         static_cast<unsigned long long>(s + 2), static_cast<unsigned long long>(reported),
         static_cast<unsigned long long>(both));

  // one line past E: the window runs out first
  send_packet(env, 0, plain, s + 5, kHeartbeat);
  settle(env, 800);
  uint64_t one = env.frames.back().last_cycle;
  reported = record_at(env, plain, s + 4, fr::kRecordGap);
  uint64_t window = env.settings.skew_window;
  expect(env, reported > one + window && reported - one < window + 40,
         "gap at %llu reported %llu cycles after one line passed E, window %llu", static_cast<unsigned long long>(s + 4),
         static_cast<unsigned long long>(reported - one), static_cast<unsigned long long>(window));

  // heartbeats at and below E change nothing
  send_packet(env, 1, plain, s + 5, kHeartbeat);
  send_packet(env, 0, plain, s + 3, kHeartbeat, env.cycle() + 10);
  settle(env, 800);
  send_packet(env, 0, plain, s + 5, 3);
  send_packet(env, 1, plain, s + 5, 3, env.cycle() + 15);
  settle(env);

  // with retransmission the heartbeats make a request of the whole gap
  uint64_t r = env.settings.channels[asking].start;
  send_packet(env, 0, asking, r, 1);
  send_packet(env, 1, asking, r, 1, env.cycle() + 5);
  settle(env);
  size_t before = env.server.seen.size();
  send_packet(env, 0, asking, r + 4, kHeartbeat);
  send_packet(env, 1, asking, r + 4, kHeartbeat, env.cycle() + 30);
  settle(env, 600);
  bool asked = env.server.seen.size() > before && env.server.seen[before].first == r + 1 && env.server.seen[before].count == 3;
  expect(env, asked, "no request for 3 messages from %llu", static_cast<unsigned long long>(r + 1));
  expect(env, env.checker.tracks[asking].e == r + 4 && env.checker.tracks[asking].gaps == 0,
         "retransmission channel records end at %llu with %llu gaps",
         static_cast<unsigned long long>(env.checker.tracks[asking].e),
         static_cast<unsigned long long>(env.checker.tracks[asking].gaps));
  env.finish();
  note(env, "gap by heartbeats on both lines, by one line and the window, and requested");
}

// a gap filled around the cycle its window or its retransmission timeout expires
FEED_TEST(t_timer_fill, 2000000) {
  env.settings.skew_window = 200;
  env.settings.retx_timeout = 300;
  env.settings.retx_retries = 0;
  env.start();
  const int plain = 6;
  const int asking = 7;
  const int timed = 8;
  env.enable(plain);
  env.enable(asking, false, true);
  env.enable(timed, false, true);
  env.accounting.model_counters = false;
  env.accounting.model_records = false;
  no_drops(env);

  int filled = 0;
  int reported = 0;
  const int window = env.settings.skew_window;

  // window: line A passes E, line B fills the gap about a window later
  for (int channel : {plain, asking}) {
    env.server.policy.latency = 60;
    uint64_t e = env.settings.channels[channel].start;
    for (int offset = window - 10; offset <= window + 10; offset++) {
      uint64_t t = env.cycle() + 4;
      send_packet(env, 0, channel, e + 1, 1, t);
      send_packet(env, 1, channel, e, 1, t + static_cast<uint64_t>(offset));
      send_packet(env, 1, channel, e + 1, 1, t + static_cast<uint64_t>(offset) + 12);
      settle(env, 400);
      if (record_at(env, channel, e, fr::kRecordGap)) {
        reported++;
      } else {
        filled++;
      }
      e += 2;
    }
  }

  int window_filled = filled;
  int window_reported = reported;
  filled = reported = 0;

  // timeout: the answer comes around the cycle the request times out
  uint64_t e = env.settings.channels[timed].start;
  for (int offset = -30; offset <= 10; offset++) {
    env.server.policy.latency = static_cast<uint64_t>(static_cast<int>(env.settings.retx_timeout) + offset);
    uint64_t t = env.cycle() + 4;
    send_packet(env, 0, timed, e + 1, 1, t);
    send_packet(env, 1, timed, e + 1, 1, t + 3);
    settle(env, 800);
    if (record_at(env, timed, e, fr::kRecordGap)) {
      reported++;
    } else {
      filled++;
    }
    e += 2;
  }
  env.finish();
  note(env, "around the window %d gaps filled and %d reported, around the timeout %d filled and %d reported",
       window_filled, window_reported, filled, reported);
}

// answers after their gap was reported, and an answer outside the gap
FEED_TEST(t_late_retx, 400000) {
  env.settings.retx_timeout = 500;
  env.settings.retx_retries = 1;
  env.start();
  const int channel = 9;
  env.enable(channel, false, true);
  env.server.policy.latency = 1400;
  no_drops(env);

  uint64_t e = env.settings.channels[channel].start;
  send_both(env, channel, e, 1, 10);
  settle(env);
  send_both(env, channel, e + 3, 2, 10);
  settle(env, 3000);

  expect(env, record_at(env, channel, e + 1, fr::kRecordGap) != 0, "the gap at %llu was not reported",
         static_cast<unsigned long long>(e + 1));
  expect(env, env.server.seen.size() == 2, "%zu requests, expected the first and one repeat", env.server.seen.size());
  uint64_t answers = 0;
  for (const SentFrame& frame : env.frames) answers += frame.plan.retx && frame.counted;
  expect(env, answers == 2 && env.checker.retx_records == 0, "%llu answers sent, %llu forwarded",
         static_cast<unsigned long long>(answers), static_cast<unsigned long long>(env.checker.retx_records));

  // an answer ahead of E is never held, and an answer of count 0 or 0xffff is only counted
  send_packet(env, 1, channel, e + 8, 2, 0, true);
  send_packet(env, 0, channel, e + 9, kHeartbeat, 0, true);
  send_packet(env, 1, channel, e + 9, kEndOfSession, 0, true);
  settle(env);
  expect(env, !env.checker.tracks[channel].ended, "an end packet from the server ended the session");
  send_both(env, channel, e + 5, 5, 10);
  settle(env);
  env.finish();
  note(env, "late answers and an answer ahead of E dropped as duplicates");
}

}  // namespace feedtb
