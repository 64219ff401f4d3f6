#include "tb_tests.h"

#include <cstdarg>

#include "tb_traffic.h"

namespace feedtb {

std::vector<TestCase>& all_tests() {
  static std::vector<TestCase> tests;
  return tests;
}

void no_drops(Env& env) {
  for (int l = 0; l < kNumLines; l++) {
    for (int i : {kOvfCells, kOvfHold, kDrain}) env.accounting.zero.push_back(line_counter(l, i));
  }
}

void all_delivered(Env& env, const Traffic& traffic) {
  for (int c : traffic.config.channels) {
    const Track& track = env.checker.tracks[c];
    if (track.e != traffic.next[c] || track.lost)
      env.log.error(env.cycle(), "test", "channel %d: records end at %llu with %llu lost, the exchange sent up to %llu", c,
                    static_cast<unsigned long long>(track.e), static_cast<unsigned long long>(track.lost),
                    static_cast<unsigned long long>(traffic.next[c]));
  }
}

std::vector<GapTimes> gap_times(Env& env, const Traffic& traffic) { return gap_times(env, traffic.common); }

std::vector<GapTimes> gap_times(Env& env, const std::vector<LostPacket>& losses) {
  std::vector<GapTimes> times;
  for (const LostPacket& lost : losses) {
    GapTimes t;
    t.channel = lost.channel;
    t.seq = lost.seq;
    t.end = lost.end;
    for (const SentFrame& frame : env.frames) {
      if (frame.plan.channel != lost.channel || frame.plan.retx || frame.plan.noise || !frame.counted) continue;
      if (frame.plan.fault != fr::Fault::none || frame.plan.seq <= lost.seq) continue;
      int l = frame.line;
      if (!t.seen_past[l] || frame.last_cycle < t.past[l]) t.past[l] = frame.last_cycle;
      t.seen_past[l] = true;
    }
    const auto& history = env.checker.history[lost.channel];
    for (size_t i = 0; i < history.size(); i++) {
      if (history[i].end() == lost.seq) {
        t.reached = env.checker.history_cycles[lost.channel][i];
        break;
      }
    }
    if (t.seen_past[0] || t.seen_past[1]) {
      t.opened = true;
      uint64_t first = t.seen_past[0] && t.seen_past[1] ? std::min(t.past[0], t.past[1]) : t.past[t.seen_past[0] ? 0 : 1];
      uint64_t both = t.seen_past[0] && t.seen_past[1] ? std::max(t.past[0], t.past[1]) : UINT64_MAX;
      t.open = std::max(first, t.reached);
      t.definite = std::max(std::min(both, first + env.settings.skew_window), t.reached);
    }
    times.push_back(t);
  }
  return times;
}

uint64_t record_at(Env& env, int channel, uint64_t seq, uint8_t type) {
  const auto& history = env.checker.history[channel];
  for (size_t i = 0; i < history.size(); i++) {
    const fr::Record& record = history[i];
    uint64_t first = record.type == fr::kRecordData ? record.seq + record.skip : record.seq;
    if (record.type == type && first == seq) return env.checker.history_cycles[channel][i];
  }
  return 0;
}

int send_packet(Env& env, int line, int channel, uint64_t seq, uint16_t count, uint64_t at, bool retx) {
  PacketPlan plan;
  plan.channel = channel;
  plan.seq = seq;
  plan.count = count;
  plan.retx = retx;
  const Track& track = env.checker.tracks[channel];
  plan.session = track.armed ? track.session : env.settings.channels[channel].session;
  return env.send(line, plan, at * kWireUnit);
}

void send_both(Env& env, int channel, uint64_t seq, uint16_t count, uint64_t gap) {
  send_packet(env, 0, channel, seq, count);
  send_packet(env, 1, channel, seq, count, env.cycle() + gap);
}

void settle(Env& env, uint64_t quiet, uint64_t limit) {
  env.run_until([&] { return env.lines_idle(); }, limit, "lines idle");
  uint64_t begin = env.cycle();
  env.run_until(
      [&] {
        return !env.records.mid_packet() && env.cycle() - std::max(env.records.last_beat_cycle(), begin) >= quiet;
      },
      limit, "records quiet");
}

uint64_t counter_now(Env& env, int k) {
  env.step(4);
  return env.read_counter(k);
}

uint64_t sized(Env& env, uint64_t packets, uint64_t full) { return env.options().full ? full : packets; }

void note(Env& env, const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  env.notes.push_back(text);
  env.log.info("%s", text);
}

void expect(Env& env, bool condition, const char* fmt, ...) {
  if (condition) return;
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  env.log.error(env.cycle(), "test", "%s", text);
}

}  // namespace feedtb
