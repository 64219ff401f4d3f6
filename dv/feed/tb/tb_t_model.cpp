#include <string>

#include "tb_tests.h"

namespace feedtb {

namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

constexpr int kAny = -1;
constexpr int kFromA = fr::kSourceLineA;
constexpr int kFromB = fr::kSourceLineB;
constexpr int kRetxA = fr::kSourceRetxA;

// one record as a case lists it: data [first, end) of new messages, gap [first, end), or end at first
struct Want {
  uint8_t type = fr::kRecordData;
  uint64_t first = 0;
  uint64_t end = 0;
  int source = kAny;
};

Want data(uint64_t first, uint64_t end, int source = kAny) { return {fr::kRecordData, first, end, source}; }
Want gap(uint64_t first, uint64_t end) { return {fr::kRecordGap, first, end, kAny}; }
Want end_record(uint64_t at) { return {fr::kRecordEnd, at, at, kAny}; }

bool matches(const fr::Record& record, const Want& want) {
  if (record.type != want.type) return false;
  switch (record.type) {
    case fr::kRecordData:
      return record.seq + record.skip == want.first && record.seq + record.count == want.end &&
             (want.source == kAny || record.source == want.source);
    case fr::kRecordGap:
      return record.first_lost == want.first && record.first_lost + record.lost_count == want.end;
    default:
      return record.seq == want.first;
  }
}

std::string listed(const std::vector<fr::Record>& records, size_t from) {
  std::string text;
  for (size_t i = from; i < records.size(); i++) text += (text.empty() ? "" : "; ") + fr::describe(records[i]);
  return text.empty() ? "none" : text;
}

// the channel's records from index from are exactly these
bool records_are(Env& env, int channel, size_t from, const std::vector<Want>& wants, const char* what) {
  const auto& history = env.checker.history[channel];
  bool same = history.size() == from + wants.size();
  for (size_t i = 0; same && i < wants.size(); i++) same = matches(history[from + i], wants[i]);
  expect(env, same, "%s, channel %d: records %s", what, channel, listed(history, from).c_str());
  return same;
}

const fr::Record* record_of(Env& env, int channel, uint64_t first) {
  const auto& history = env.checker.history[channel];
  for (size_t i = 0; i < history.size(); i++) {
    const fr::Record& record = history[i];
    if (record.type == fr::kRecordData && record.seq + record.skip == first) return &record;
  }
  return nullptr;
}

uint64_t record_cycle(Env& env, int channel, uint64_t first) {
  const auto& history = env.checker.history[channel];
  for (size_t i = 0; i < history.size(); i++) {
    const fr::Record& record = history[i];
    if (record.type == fr::kRecordData && record.seq + record.skip == first) return env.checker.history_cycles[channel][i];
  }
  return 0;
}

size_t gaps_of(Env& env, int channel, size_t from) {
  size_t gaps = 0;
  const auto& history = env.checker.history[channel];
  for (size_t i = from; i < history.size(); i++) gaps += history[i].type == fr::kRecordGap;
  return gaps;
}

// one message length a channel, so that frame sizes are known. A message of 1 byte makes a
// 65-byte frame, and messages of 62 bytes fill one cell each.
void set_up(Env& env, int channel, uint64_t start, int length, bool retx = false, bool learn = false,
            uint16_t hold_limit = 2047) {
  env.settings.channels[channel].start = start;
  env.settings.channels[channel].hold_limit = hold_limit;
  env.streams.shapes[channel] = {length, length};
  env.enable(channel, learn, retx);
}

void rearm(Env& env, int channel) {
  const ChannelSettings& settings = env.settings.channels[channel];
  bool learn = settings.learn;
  bool retx = settings.retx;
  env.disable(channel);
  env.step(16);
  env.enable(channel, learn, retx);
}

// half a cycle early, so that frames queued together leave at the contract's minimum spacing
// instead of a cycle later
int send_early(Env& env, int line, int channel, uint64_t seq, uint16_t count, uint64_t at) {
  PacketPlan plan;
  plan.channel = channel;
  plan.seq = seq;
  plan.count = count;
  plan.session = env.checker.tracks[channel].session;
  return env.send(line, plan, at * kWireUnit - kWireUnit / 2);
}

int send_answer(Env& env, int line, int channel, uint64_t seq, uint16_t count, uint64_t at) {
  PacketPlan plan;
  plan.channel = channel;
  plan.seq = seq;
  plan.count = count;
  plan.retx = true;
  plan.session = env.checker.tracks[channel].session;
  return env.send(line, plan, at * kWireUnit, true);
}

uint64_t last_beat(Env& env, int tag) { return env.frames[static_cast<size_t>(tag)].last_cycle; }

uint32_t held_cells(Env& env, int channel) { return env.apb_read(channel_reg(channel, kChStatus)) >> 16 & 0x7ff; }

int mode_of(Env& env, int channel) { return static_cast<int>(env.apb_read(channel_reg(channel, kChStatus)) & 7); }

// the busy channels' frees send no record, so quiet output does not show that they are done
void wait_free(Env& env) {
  const uint32_t all_holds = kHoldDescriptors | kHoldDescriptors << 16;
  env.run_until([&] { return env.apb_read(kRegHoldFree) == all_holds; }, 4000, "every hold descriptor free");
}

void step_to(Env& env, uint64_t cycle) {
  if (env.cycle() < cycle) env.step(cycle - env.cycle());
}

// channels that keep the re-examination source busy: each holds a run of packets on one line
// behind a packet that only the other line brings, half of them on each line. The fill covers
// the whole run, so that its re-examination frees the heads as duplicates, one per event, and
// sends no record, and the record queue never holds the sequencer. Both lines fill at once.
class Busy {
 public:
  Busy(Env& env, int first, int count, int heads) : env_(env), heads_(heads) {
    for (int c = first; c < first + count; c++) {
      set_up(env, c, env.settings.channels[c].start, 1);
      channels_.push_back(c);
      next_.push_back(env.settings.channels[c].start);
    }
  }

  // the held runs, then each line's own frames of the case, all decided before the fills
  void hold(const std::function<void(uint64_t at)>& own) {
    uint64_t at = env_.cycle() + 4;
    for (size_t i = 0; i < channels_.size(); i++) {
      for (int h = 1; h <= heads_; h++) send_early(env_, held_line(i), channels_[i], next_[i] + h, 1, at);
    }
    own(at);
    env_.run_until([&] { return env_.lines_idle(); }, 4000, "held runs sent");
    env_.step(16);
  }

  // the fills from the next cycles; the cycle from which both lines are free again
  uint64_t fill() {
    uint64_t at = env_.cycle() + 4;
    for (size_t i = 0; i < channels_.size(); i++) {
      send_early(env_, 1 - held_line(i), channels_[i], next_[i], static_cast<uint16_t>(heads_ + 1), at);
      next_[i] += static_cast<uint64_t>(heads_) + 1;
    }
    // a fill frame of up to ten 1-byte messages takes under 4 cycles of wire time
    return at + 4 * (channels_.size() + 1) / 2 + 4;
  }

  // stale heads freed on a line by one fill of every channel
  uint64_t duplicates(int line) const {
    uint64_t runs = 0;
    for (size_t i = 0; i < channels_.size(); i++) runs += held_line(i) == line;
    return runs * static_cast<uint64_t>(heads_);
  }

 private:
  int held_line(size_t i) const { return static_cast<int>(i % 2); }

  Env& env_;
  int heads_;
  std::vector<int> channels_;
  std::vector<uint64_t> next_;
};

constexpr int kBusyChannels = 20;
constexpr int kBusyHeads = 8;

}  // namespace

// counterexample feed_model_expiry_while_pending. The window is swept against B's 100 by
// moving B's last beat 6 to 30 cycles after A's 101, and line A holds one packet (the case) or
// three, so that the re-examination stays pending for more cycles. The cycle in which the
// expiry meets the pending flag is internal, so the sweep crosses it rather than hitting it.
FEED_TEST(t_model_expiry_while_pending, 400000) {
  env.settings.skew_window = 16;
  env.start();
  const int channel = 0;
  const uint64_t s = 100;
  env.accounting.model_records = false;
  env.accounting.model_counters = false;
  set_up(env, channel, s, 62);

  int with_gap = 0;
  int without = 0;
  std::string pattern;
  for (uint64_t held : {1, 3}) {
    pattern += pattern.empty() ? "" : " ";
    for (uint64_t offset = 6; offset <= 30; offset++) {
      if (with_gap + without > 0) rearm(env, channel);
      size_t from = env.checker.history[channel].size();
      uint64_t t = env.cycle() + 4;
      int first_held = send_packet(env, 0, channel, s + 1, 1, t);
      for (uint64_t m = 2; m <= held; m++) send_packet(env, 0, channel, s + m, 1, t);
      int filling = send_packet(env, 1, channel, s, 1, t + offset);
      settle(env, 100);
      uint64_t after = held + 1;
      // A's copy goes with B's, so that no frame meets the ended channel
      send_packet(env, 0, channel, s + after, 1, env.cycle() + 4);
      for (uint64_t m = 1; m <= after; m++) send_packet(env, 1, channel, s + m, 1, env.cycle() + 4);
      send_packet(env, 1, channel, s + after + 1, kEndOfSession);
      settle(env, 100);

      uint64_t distance = last_beat(env, filling) - last_beat(env, first_held);
      char what[96];
      snprintf(what, sizeof(what), "%llu held on A, B's %llu %llu cycles after A's %llu", ull(held), ull(s), ull(distance),
               ull(s + 1));
      bool reported = gaps_of(env, channel, from) > 0;
      std::vector<Want> wants = {reported ? gap(s, s + 1) : data(s, s + 1, kFromB)};
      for (uint64_t m = 1; m <= held; m++) wants.push_back(data(s + m, s + m + 1, kFromA));
      wants.push_back(data(s + after, s + after + 1));
      wants.push_back(end_record(s + after + 1));
      records_are(env, channel, from, wants, what);
      expect(env, mode_of(env, channel) == kModeEnded, "%s: channel not ENDED", what);
      (reported ? with_gap : without)++;
      if (pattern.empty() || pattern.back() == ' ') pattern += std::to_string(distance) + ":";
      pattern += reported ? 'G' : '.';
    }
  }
  env.finish();
  expect(env, with_gap > 0 && without > 0, "the sweep did not cross the window: %d rounds with a gap record, %d without",
         with_gap, without);
  note(env, "%d rounds: B's 100 decided in time %d times, the window reported [100,101) %d times, no other gap (%s)",
       with_gap + without, without, with_gap, pattern.c_str());
}

// counterexample feed_model_fr3_stale_head. The re-examination source is kept busy by 20
// channels filled just ahead of the case, and the case's channels are numbered above them. Line
// B's events are 3 to 5 cycles apart, because two frames of one line cannot end closer at the
// input contract, so the case's spacings of 1 and 2 cycles are not driven. Which event the round
// robin picks first is internal, so B's 103 is judged to have met the pending re-examination
// when A's 102 left later after B's 103 than B's 100 left after its own last beat.
FEED_TEST(t_model_fr3_stale_head, 400000) {
  env.settings.skew_window = 3000;
  env.start();
  env.accounting.model_records = false;
  env.accounting.model_counters = false;
  env.checker.allow_gaps = false;
  no_drops(env);
  Busy busy(env, 0, kBusyChannels, kBusyHeads);

  const uint64_t s = 100;
  int round = 0;
  int stale = 0;
  int met = 0;
  for (uint64_t spacing : {3, 4, 5}) {
    for (bool end_packet : {false, true}) {
      const int channel = kBusyChannels + round++;
      set_up(env, channel, s, 1);
      uint64_t dup_a = counter_now(env, line_counter(0, kDuplicate));
      uint64_t dup_b = counter_now(env, line_counter(1, kDuplicate));
      busy.hold([&](uint64_t at) {
        send_early(env, 0, channel, s + 1, 1, at);
        send_early(env, 0, channel, s + 2, 1, at);
      });
      uint64_t own = busy.fill();
      int first = send_early(env, 1, channel, s, 1, own);
      send_early(env, 1, channel, s + 1, 1, own + spacing);
      int last = end_packet ? send_early(env, 1, channel, s + 3, kEndOfSession, own + 2 * spacing)
                            : send_early(env, 1, channel, s + 3, 1, own + 2 * spacing);
      settle(env, 200);
      wait_free(env);

      char what[64];
      snprintf(what, sizeof(what), "B's events %llu cycles apart%s", ull(spacing), end_packet ? ", end packet" : "");
      std::vector<Want> wants = {data(s, s + 1, kFromB), data(s + 1, s + 2), data(s + 2, s + 3, kFromA)};
      wants.push_back(end_packet ? end_record(s + 3) : data(s + 3, s + 4, kFromB));
      records_are(env, channel, 0, wants, what);
      const fr::Record* second = record_of(env, channel, s + 1);
      bool from_b = second && second->source == kFromB;
      uint64_t dups_a = counter_now(env, line_counter(0, kDuplicate)) - dup_a - busy.duplicates(0);
      uint64_t dups_b = counter_now(env, line_counter(1, kDuplicate)) - dup_b - busy.duplicates(1);
      expect(env, dups_a == (from_b ? 1u : 0u) && dups_b == (from_b ? 0u : 1u),
             "%s: DUPLICATE %llu on A and %llu on B for the channel, expected one for the copy of 101 not forwarded", what,
             ull(dups_a), ull(dups_b));
      expect(env, held_cells(env, channel) == 0, "%s: cells still held", what);
      expect(env, mode_of(env, channel) == (end_packet ? kModeEnded : kModeRun), "%s: channel in mode %s", what,
             mode_name(mode_of(env, channel)));
      stale += from_b;
      uint64_t in_order = record_cycle(env, channel, s) - last_beat(env, first);
      met += from_b && record_cycle(env, channel, s + 2) > last_beat(env, last) + in_order;
    }
  }
  env.finish();
  expect(env, stale > 0, "B's 101 was never decided ahead of the re-examination");
  note(env,
       "%d rounds, no gap record: A's 101 stale and freed as DUPLICATE in %d, B's last event judged to meet the pending "
       "re-examination in %d",
       round, stale, met);
}

// counterexample feed_model_gap_after_report. B's 102 follows B's 101 by 3 to 6 cycles, the
// closest one line allows, and 20 busy channels keep the re-examination after the gap record
// pending, so that 102 can be decided before it. One round runs without the busy channels.
// The pick order is internal, so 102 is judged to have met the pending re-examination when 101
// left later after B's 102 than the gap record left after B's 101.
FEED_TEST(t_model_gap_after_report, 400000) {
  env.settings.skew_window = 3000;
  env.start();
  env.accounting.model_records = false;
  env.accounting.model_counters = false;
  no_drops(env);
  Busy busy(env, 0, kBusyChannels, kBusyHeads);

  const uint64_t s = 100;
  int round = 0;
  int met = 0;
  for (uint64_t spacing : {3, 4, 5, 6, 3}) {
    bool busy_round = round < 4;
    const int channel = kBusyChannels + round++;
    set_up(env, channel, s, 1);
    auto own_a = [&](uint64_t at) { send_early(env, 0, channel, s + 3, kEndOfSession, at); };
    uint64_t t = env.cycle() + 4;
    if (busy_round) {
      busy.hold(own_a);
      t = busy.fill();
    } else {
      own_a(t);
      t += 40;
    }
    int first = send_early(env, 1, channel, s + 1, 1, t);
    int second = send_early(env, 1, channel, s + 2, 1, t + spacing);
    settle(env, 200);

    char what[64];
    snprintf(what, sizeof(what), "B's 102 %llu cycles after 101%s", ull(last_beat(env, second) - last_beat(env, first)),
             busy_round ? "" : ", no busy channels");
    records_are(env, channel, 0, {gap(s, s + 1), data(s + 1, s + 2, kFromB), data(s + 2, s + 3, kFromB), end_record(s + 3)},
                what);
    expect(env, mode_of(env, channel) == kModeEnded, "%s: channel not ENDED", what);
    uint64_t reported = record_at(env, channel, s, fr::kRecordGap) - last_beat(env, first);
    met += record_cycle(env, channel, s + 1) > last_beat(env, second) + reported;
  }
  env.finish();
  note(env,
       "%d rounds, gap [100,101), 101, 102 and the end record in each; B's 102 judged to meet the pending re-examination "
       "in %d",
       round, met);
}

// counterexample feed_model_stale_head_freed. B's 100 and 101 end 1 to 5 cycles after A's packet
// that passes the hold limit, with 20 busy channels delaying the re-examination. Whether B's 101
// is decided before the re-examination reaches A's 101 is internal, so both paths are accepted
// and counted.
FEED_TEST(t_model_stale_head_freed, 400000) {
  env.settings.skew_window = 3000;
  env.start();
  env.accounting.model_records = false;
  env.accounting.model_counters = false;
  Busy busy(env, 0, kBusyChannels, kBusyHeads);

  const uint64_t s = 100;
  int round = 0;
  int stale = 0;
  for (uint64_t offset = 1; offset <= 5; offset++) {
    const int channel = kBusyChannels + round++;
    set_up(env, channel, s, 62, true, false, 2);
    uint64_t dup_a = counter_now(env, line_counter(0, kDuplicate));
    busy.hold([&](uint64_t at) { send_early(env, 0, channel, s + 1, 1, at); });
    uint64_t over_at = busy.fill();
    int over = send_early(env, 0, channel, s + 2, 2, over_at);
    int first = send_early(env, 1, channel, s, 1, over_at + 2 + offset);
    send_early(env, 1, channel, s + 1, 1, over_at + 2 + offset);
    settle(env, 200);
    send_packet(env, 1, channel, s + 2, 2);
    send_packet(env, 1, channel, s + 4, kEndOfSession);
    settle(env, 200);
    wait_free(env);

    char what[64];
    snprintf(what, sizeof(what), "B's 100 %lld cycles after the packet over the limit",
             static_cast<long long>(last_beat(env, first)) - static_cast<long long>(last_beat(env, over)));
    records_are(env, channel, 0, {gap(s, s + 1), data(s + 1, s + 2), data(s + 2, s + 4), end_record(s + 4)}, what);
    const fr::Record* head = record_of(env, channel, s + 2);
    expect(env, head && head->skip == 0, "%s: [102,104) not forwarded whole", what);
    const fr::Record* second = record_of(env, channel, s + 1);
    bool from_b = second && second->source == kFromB;
    uint64_t dups_a = counter_now(env, line_counter(0, kDuplicate)) - dup_a - busy.duplicates(0);
    expect(env, dups_a == (from_b ? 1u : 0u), "%s: DUPLICATE %llu on A for the channel with 101 from line %c", what,
           ull(dups_a), from_b ? 'B' : 'A');
    expect(env, held_cells(env, channel) == 0 && mode_of(env, channel) == kModeEnded, "%s: cells held or channel not ENDED",
           what);
    stale += from_b;
  }
  env.accounting.exact.push_back({global_counter(kRequests), 0});
  env.finish();
  expect(env, stale > 0, "B's 101 was never decided ahead of the re-examination");
  note(env, "%d rounds: gap [100,101) by the hold limit in each, 101 from line B with A's stale head freed in %d", round,
       stale);
}

// counterexample feed_model_gap_end_from_l, and the same with a heartbeat two messages ahead
FEED_TEST(t_model_gap_end_from_l, 200000) {
  env.settings.skew_window = 16;
  env.start();
  const uint64_t s = 100;
  for (int channel : {0, 1}) {
    set_up(env, channel, s, 20);
    uint64_t ahead = s + 1 + static_cast<uint64_t>(channel);
    int heartbeat = send_packet(env, 0, channel, ahead, kHeartbeat);
    settle(env, 100);
    uint64_t reported = record_at(env, channel, s, fr::kRecordGap);
    expect(env, reported > last_beat(env, heartbeat) + 16 && reported < last_beat(env, heartbeat) + 16 + 256,
           "channel %d: gap record at cycle %llu, heartbeat at %llu", channel, ull(reported), ull(last_beat(env, heartbeat)));
    for (uint64_t m = ahead; m < ahead + 2; m++) {
      send_packet(env, 0, channel, m, 1);
      send_packet(env, 1, channel, m, 1);
    }
    settle(env, 100);
    records_are(env, channel, 0, {gap(s, ahead), data(ahead, ahead + 1), data(ahead + 1, ahead + 2)},
                "heartbeat ahead of E, then the next two packets");
  }
  env.finish();
  note(env, "gap records [100,101) and [100,102) ended at line A's L from a heartbeat, then every packet once");
}

// counterexample feed_model_gap_end_from_head, and the same with a held packet of two messages
FEED_TEST(t_model_gap_end_from_head, 200000) {
  env.settings.skew_window = 16;
  env.start();
  const uint64_t s = 100;
  for (int channel : {0, 1}) {
    set_up(env, channel, s, 20);
    uint16_t count = static_cast<uint16_t>(1 + channel);
    send_packet(env, 0, channel, s + 1, count);
    settle(env, 100);
    records_are(env, channel, 0, {gap(s, s + 1), data(s + 1, s + 1 + count, kFromA)}, "A's held packet after the window");
    const fr::Record* held = record_of(env, channel, s + 1);
    expect(env, held && held->skip == 0, "channel %d: the held packet not forwarded whole", channel);
  }
  env.finish();
  note(env, "gap records ended at the held head's S (101), not at line A's L, and the held packets forwarded");
}

// counterexample feed_model_arm_with_held. The disable is written 1 to 8 cycles after the
// record of [101,103) has left, so after its decision, with 20 busy channels delaying the
// re-examination that would free A's stale head. The re-examination's cycle is internal, so each
// round counts whether A's [101,103) left as DRAIN or DUPLICATE.
FEED_TEST(t_model_arm_with_held, 400000) {
  env.settings.skew_window = 3000;
  env.start();
  env.accounting.model_records = false;
  env.accounting.model_counters = false;
  Busy busy(env, 0, kBusyChannels, kBusyHeads);

  const uint64_t s = 100;
  int round = 0;
  int drained = 0;
  std::vector<int> channels;
  std::vector<size_t> armed_from;
  uint64_t recorded = 0;
  int watched = -1;
  env.checker.on_record = [&](const fr::Record& record, const Packet& packet) {
    if (record.channel == watched && record.type == fr::kRecordData && record.seq == s + 1) recorded = packet.last_cycle;
  };
  std::string paths;
  for (int offset = 1; offset <= 8; offset++) {
    const int channel = kBusyChannels + round++;
    channels.push_back(channel);
    set_up(env, channel, s, 1);
    uint64_t drain_a = counter_now(env, line_counter(0, kDrain));
    uint64_t dup_a = counter_now(env, line_counter(0, kDuplicate));
    busy.hold([&](uint64_t at) { send_early(env, 0, channel, s + 1, 2, at); });
    uint64_t own = busy.fill();
    send_early(env, 1, channel, s, 1, own);
    send_early(env, 1, channel, s + 1, 2, own);
    watched = channel;
    recorded = 0;
    env.run_until([&] { return recorded != 0; }, 2000, "the record of [101,103)");

    // the write's access cycle follows its setup
    step_to(env, recorded + static_cast<uint64_t>(offset) - 1);
    uint64_t access = env.cycle() + 1;
    env.settings.channels[channel].enable = false;
    env.write_ctrl(channel);
    env.settings.channels[channel].enable = true;
    env.write_ctrl(channel);
    env.checker.arm(channel, s, env.settings.channels[channel].session);
    settle(env, 100);
    wait_free(env);

    char what[64];
    snprintf(what, sizeof(what), "disable %llu cycles after the record of [101,103)", ull(access - recorded));
    records_are(env, channel, 0, {data(s, s + 1, kFromB), data(s + 1, s + 3)}, what);
    uint64_t drains = counter_now(env, line_counter(0, kDrain)) - drain_a;
    uint64_t dups = counter_now(env, line_counter(0, kDuplicate)) - dup_a - busy.duplicates(0);
    const fr::Record* whole_record = record_of(env, channel, s + 1);
    bool forwarded_a = whole_record && whole_record->source == kFromA;
    expect(env, drains + dups + (forwarded_a ? 1 : 0) == 1, "%s: A's [101,103) ended %llu times as DRAIN and %llu as DUPLICATE%s",
           what, ull(drains), ull(dups), forwarded_a ? ", and was forwarded" : "");
    uint32_t status = env.apb_read(channel_reg(channel, kChStatus));
    expect(env, (status & 7) == kModeRun && (status >> 16 & 0x7ff) == 0 && env.channel_e(channel) == s,
           "%s: after arming again CH_STATUS 0x%08x and E %llu, expected RUN with nothing held and E 100", what, status,
           ull(env.channel_e(channel)));
    drained += drains == 1;
    paths += drains == 1 ? 'D' : forwarded_a ? 'F' : 'U';
    armed_from.push_back(env.checker.history[channel].size());
  }

  // a short window for the gaps after arming again
  env.settings.skew_window = 64;
  env.program_globals();
  for (size_t i = 0; i < channels.size(); i++) {
    int channel = channels[i];
    size_t from = armed_from[i];
    send_packet(env, 1, channel, s + 3, 1);
    send_packet(env, 1, channel, s + 4, kEndOfSession);
    settle(env, 200);
    records_are(env, channel, from, {gap(s, s + 3), data(s + 3, s + 4, kFromB), end_record(s + 4)},
                "armed again at 100, then B's [103,104) and the end packet");
  }
  env.finish();
  expect(env, drained > 0, "the disable never found A's stale [101,103) held");
  note(env,
       "%d rounds: A's stale [101,103) freed by the drain in %d (D drain, U duplicate, F forwarded: %s), each channel armed "
       "again at 100 and ended after gap [100,103)",
       round, drained, paths.c_str());
}

// counterexample feed_model_end_by_any_decision (a gap record reaches the stored end), and the
// same end reached by a retransmission and by a re-examined head
FEED_TEST(t_model_end_by_any_decision, 200000) {
  env.settings.skew_window = 16;
  env.settings.retx_timeout = 400;
  env.start();
  env.server.policy.latency = 100;
  env.server.policy.line = 1;
  const uint64_t s = 100;
  const int by_gap = 0;
  const int by_retx = 1;
  const int by_head = 2;
  set_up(env, by_gap, s, 20, false, true);
  set_up(env, by_retx, s, 20, true, true);
  set_up(env, by_head, s, 20);
  env.server.offered(by_retx, s + 4);

  for (int channel : {by_gap, by_retx}) {
    send_packet(env, 0, channel, s, 2);
    send_packet(env, 0, channel, s + 4, kEndOfSession);
  }
  settle(env, 400);
  send_packet(env, 0, by_head, s + 2, 2);
  send_packet(env, 0, by_head, s + 4, kEndOfSession);
  send_packet(env, 1, by_head, s, 2, env.cycle() + 10);
  settle(env, 200);

  records_are(env, by_gap, 0, {data(s, s + 2, kFromA), gap(s + 2, s + 4), end_record(s + 4)}, "end reached by a gap record");
  records_are(env, by_retx, 0, {data(s, s + 2, kFromA), data(s + 2, s + 4, fr::kSourceRetxB), end_record(s + 4)},
              "end reached by a retransmission");
  records_are(env, by_head, 0, {data(s, s + 2, kFromB), data(s + 2, s + 4, kFromA), end_record(s + 4)},
              "end reached by a re-examined head");
  for (int channel : {by_gap, by_retx, by_head})
    expect(env, mode_of(env, channel) == kModeEnded, "channel %d in mode %s", channel, mode_name(mode_of(env, channel)));
  env.finish();
  note(env, "end records after a gap record, a retransmission and a re-examined head that reached the stored end");
}

// counterexample feed_model_retx_not_held. The server answers the first request with 101 alone;
// one channel has the repeat answered with 100 and 101, the other has it lost.
FEED_TEST(t_model_retx_not_held, 200000) {
  env.settings.skew_window = 64;
  env.settings.retx_timeout = 600;
  env.settings.retx_retries = 1;
  env.settings.retx_max_count = 2;
  env.start();
  env.server.policy.silent = true;
  const uint64_t s = 100;
  const int answered = 0;
  const int silent = 1;
  std::array<int, 2> asked{};
  env.server.on_request = [&](const RequestSeen& request) {
    if (request.channel != answered && request.channel != silent) return;
    int n = asked[request.channel]++;
    uint64_t at = request.cycle + 100;
    if (n == 0) send_answer(env, 0, request.channel, s + 1, 1, at);
    if (n == 1 && request.channel == answered) {
      send_answer(env, 0, request.channel, s, 1, at);
      send_answer(env, 0, request.channel, s + 1, 1, at);
    }
  };
  std::vector<int> dropped;
  for (int channel : {answered, silent}) {
    set_up(env, channel, s, 62, true, false, 2);
    send_packet(env, 1, channel, s + 2, 2);
  }
  env.frame_hooks.push_back([&](const SentFrame& frame) {
    if (frame.plan.retx && frame.plan.seq == s + 1 && frame.counted && dropped.size() < 2)
      dropped.push_back(frame.plan.channel);
  });
  env.run_until([&] { return dropped.size() == 2; }, 20000, "the first answers");
  env.step(40);
  for (int channel : {answered, silent}) {
    uint32_t status = env.apb_read(channel_reg(channel, kChStatus));
    expect(env, (status & 7) == kModeRecover && (status >> 16 & 0x7ff) == 2,
           "channel %d after the answer 101 alone: CH_STATUS 0x%08x, expected RECOVER with 2 cells held", channel, status);
    expect(env, env.checker.history[channel].empty(), "channel %d: records %s after the answer 101 alone", channel,
           listed(env.checker.history[channel], 0).c_str());
  }
  settle(env, 2000);

  for (int channel : {answered, silent}) {
    int requests = 0;
    for (const RequestSeen& request : env.server.seen) {
      if (request.channel != channel) continue;
      requests++;
      expect(env, request.first == s && request.count == 2, "channel %d request %d for %llu count %u, expected 100 count 2",
             channel, requests, ull(request.first), request.count);
    }
    expect(env, requests == 2, "channel %d made %d requests, expected the first and one repeat", channel, requests);
  }
  records_are(env, answered, 0, {data(s, s + 1, kRetxA), data(s + 1, s + 2, kRetxA), data(s + 2, s + 4, kFromB)},
              "repeat answered");
  records_are(env, silent, 0, {gap(s, s + 2), data(s + 2, s + 4, kFromB)}, "repeat not answered");
  env.accounting.exact.push_back({line_counter(0, kDuplicate), 2});
  env.accounting.exact.push_back({line_counter(0, kRetx), 4});
  // the repeat of each channel, and the report of the one left unanswered
  env.accounting.exact.push_back({global_counter(kRetxTimeout), 3});
  env.finish();
  note(env,
       "the answer 101 above E dropped on both channels with 2 cells held, then forwarded after the repeat or a gap "
       "[100,102)");
}

// counterexample feed_model_state_bypass. Two frames of one line end at least 3 cycles apart,
// so the case's A 100 and 101 in consecutive cycles are driven at that spacing, and the
// consecutive decisions come from A's 100 and B's 101 ending -2 to 3 cycles apart.
FEED_TEST(t_model_state_bypass, 200000) {
  env.start();
  const int channel = 0;
  uint64_t e = 100;
  set_up(env, channel, e, 1);
  env.checker.allow_gaps = false;
  no_drops(env);

  uint64_t dups[kNumLines] = {0, 0};
  send_early(env, 0, channel, e, 1, env.cycle() + 4);
  send_early(env, 0, channel, e + 1, 1, env.cycle() + 4);
  send_packet(env, 1, channel, e, 1, env.cycle() + 60);
  send_packet(env, 1, channel, e + 1, 1, env.cycle() + 60);
  settle(env, 100);
  records_are(env, channel, 0, {data(e, e + 1, kFromA), data(e + 1, e + 2, kFromA)}, "A's 100 and 101 back to back");
  dups[1] += 2;
  e += 2;

  for (int offset = -2; offset <= 3; offset++) {
    size_t from = env.checker.history[channel].size();
    uint64_t t = env.cycle() + 6;
    int a = send_packet(env, 0, channel, e, 1, t);
    int b = send_packet(env, 1, channel, e + 1, 1, static_cast<uint64_t>(static_cast<int64_t>(t) + offset));
    send_packet(env, 0, channel, e + 1, 1, t + 60);
    send_packet(env, 1, channel, e, 1, t + 60);
    settle(env, 100);
    char what[64];
    snprintf(what, sizeof(what), "B's %llu %+lld cycles from A's %llu", ull(e + 1),
             static_cast<long long>(last_beat(env, b)) - static_cast<long long>(last_beat(env, a)), ull(e));
    records_are(env, channel, from, {data(e, e + 1, kFromA), data(e + 1, e + 2, kFromB)}, what);
    dups[0]++;
    dups[1]++;
    e += 2;
  }
  env.accounting.exact.push_back({line_counter(0, kDuplicate), dups[0]});
  env.accounting.exact.push_back({line_counter(1, kDuplicate), dups[1]});
  env.finish();
  expect(env, env.channel_e(channel) == e, "E is %llu, expected %llu", ull(env.channel_e(channel)), ull(e));
  note(env, "7 rounds of two packets of one channel decided close together, each message once, E %llu", ull(e));
}

// counterexample feed_model_popped_head. With one channel active and no arrival, the
// re-examination source is the only one ready, so the re-examinations after a fill come back to
// back; the pick itself stays internal. Runs of 1 and 8 held packets on line A, and 8 on line B.
FEED_TEST(t_model_popped_head, 200000) {
  env.start();
  const int channel = 0;
  uint64_t e = 100;
  set_up(env, channel, e, 1);
  env.checker.allow_gaps = false;
  no_drops(env);
  const uint32_t all_holds = kHoldDescriptors | kHoldDescriptors << 16;

  uint64_t dups[kNumLines] = {0, 0};
  struct Run {
    int held_line;
    uint64_t length;
  };
  for (Run run : {Run{0, 1}, Run{0, 8}, Run{1, 8}}) {
    size_t from = env.checker.history[channel].size();
    int fill_line = 1 - run.held_line;
    for (uint64_t m = 1; m <= run.length; m++) send_packet(env, run.held_line, channel, e + m, 1);
    send_packet(env, fill_line, channel, e, 1, env.cycle() + 40 + 4 * run.length);
    settle(env, 60);
    std::vector<Want> wants = {data(e, e + 1, fill_line)};
    for (uint64_t m = 1; m <= run.length; m++) wants.push_back(data(e + m, e + m + 1, run.held_line));
    char what[64];
    snprintf(what, sizeof(what), "%llu held on line %c", ull(run.length), "AB"[run.held_line]);
    records_are(env, channel, from, wants, what);
    expect(env, env.apb_read(kRegHoldFree) == all_holds && held_cells(env, channel) == 0,
           "%s: HOLD_FREE 0x%08x after the re-examinations", what, env.apb_read(kRegHoldFree));
    for (uint64_t m = 1; m <= run.length; m++) send_packet(env, fill_line, channel, e + m, 1);
    settle(env, 60);
    dups[fill_line] += run.length;
    e += run.length + 1;
  }
  env.accounting.exact.push_back({line_counter(0, kDuplicate), dups[0]});
  env.accounting.exact.push_back({line_counter(1, kDuplicate), dups[1]});
  env.finish();
  note(env, "runs of 1 and 8 held heads popped by back-to-back re-examinations, each forwarded once, every descriptor free");
}

// counterexample feed_model_pushed_head. A's 102 ends -2 to 3 cycles from B's 101, so that it
// is decided in the cycle after B's push or near it; the decision cycles stay internal.
FEED_TEST(t_model_pushed_head, 200000) {
  env.start();
  const uint64_t s = 100;
  int channel = 0;
  for (int offset = -2; offset <= 3; offset++, channel++) {
    set_up(env, channel, s, 1);
    uint64_t t = env.cycle() + 6;
    int b = send_packet(env, 1, channel, s + 1, 1, t);
    int a = send_packet(env, 0, channel, s + 2, 1, static_cast<uint64_t>(static_cast<int64_t>(t) + offset));
    settle(env, 100);
    char what[64];
    snprintf(what, sizeof(what), "A's 102 %+lld cycles from B's 101",
             static_cast<long long>(last_beat(env, a)) - static_cast<long long>(last_beat(env, b)));
    records_are(env, channel, 0, {gap(s, s + 1), data(s + 1, s + 2, kFromB), data(s + 2, s + 3, kFromA)}, what);
  }
  env.finish();
  note(env, "6 rounds: gap [100,101) ended at B's pushed head, then 101 (B) and 102 (A)");
}

}  // namespace feedtb
