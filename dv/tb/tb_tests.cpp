#include "tb_tests.h"

#include <algorithm>
#include <cstdarg>

namespace tb {

std::vector<TestCase>& all_tests() {
  static std::vector<TestCase> tests;
  return tests;
}

void start(Env& env) {
  env.reset(8);
  env.step(2);
}

bool settle(Env& env, uint64_t limit) {
  bool drained = env.drain(limit);
  env.step(4);
  env.finish();
  return drained;
}

void note(Env& env, const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  env.notes.push_back(text);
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

ArEvent read_of(int id, uint64_t addr, int len, int size, int burst) {
  return ArEvent{id, addr, len, size, burst, false};
}

bool wait_b(Env& env, uint64_t count, uint64_t limit) {
  return env.run_until([&] { return env.axi.b_seen() >= count; }, limit, "B responses");
}

uint64_t read_counter(Env& env, int counter) {
  uint64_t low = env.apb_read(kRegCntBase + kCntStride * counter);
  uint64_t high = env.apb_read(kRegCntBase + kCntStride * counter + 4);
  return high << 32 | low;
}

BoundCheck::BoundCheck(Env& env, std::vector<int> ids) : env_(env) {
  for (int id : ids) chains_[id];
  env_.axi.aw_hooks.push_back([this](uint64_t, const WriteBurst& burst) {
    auto it = chains_.find(burst.aw.id);
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) {
      if (it == chains_.end()) {
        unposted_[line].push_back({-1, 0});
        continue;
      }
      unposted_[line].push_back({it->first, it->second.segments.size()});
      it->second.segments.push_back({line});
    }
  });
  env_.axi.w_hooks.push_back([this](uint64_t cycle, const WriteBurst& burst, size_t) {
    auto it = chains_.find(burst.aw.id);
    if (it == chains_.end() || it->second.next_beat >= it->second.segments.size()) return;
    it->second.segments[it->second.next_beat++].beat = cycle;
  });

  // the home sees the writes of one line in allocation order, whatever their IDs
  env_.home.post_hooks.push_back([this](uint64_t cycle, const WdEvent& event, uint64_t shown) {
    auto it = unposted_.find(event.line);
    if (it == unposted_.end() || it->second.empty()) return;
    auto [id, index] = it->second.front();
    it->second.pop_front();
    if (id >= 0) {
      Segment& segment = chains_[id].segments[index];
      segment.posted = cycle;
      segment.shown = shown;
    }
    if (!it->second.empty() && it->second.front().first >= 0) {
      auto [next_id, next_index] = it->second.front();
      Segment& next = chains_[next_id].segments[next_index];
      next.line_free = cycle;
      next.crossed = next_id != id;
    }
  });

  // reset drops every unposted line, so no earlier tracker is left for the lines that follow
  env_.reset_hooks.push_back([this](uint64_t) {
    for (auto& chain : chains_) {
      auto& segments = chain.second.segments;
      segments.erase(std::remove_if(segments.begin(), segments.end(), [](const Segment& s) { return !s.posted; }),
                     segments.end());
      chain.second.next_beat = segments.size();
    }
    unposted_.clear();
  });
}

void BoundCheck::check(uint64_t extra) {
  // worst-case terms of the commit bound at 128 trackers and 16 chains
  // (Benitoite-IOCB interface, Commit bound under a hammering agent)
  const uint64_t queue_wait = kNumTrackers + kNumReadEntries - 1;
  const uint64_t queue_depth = 32;
  const uint64_t grant_to_commit = 3 + 2 * (2 * (kNumChains - 1) + 1);
  const uint64_t starved_wait = 2 * queue_depth;
  const uint64_t fixed = 13;
  const uint64_t commit_to_post = 2 * queue_depth + 1;
  uint64_t latency = static_cast<uint64_t>(env_.home.max_grant_latency());
  uint64_t bound = 3 * (latency + queue_wait) + 2 * grant_to_commit + starved_wait + fixed;
  for (auto& chain : chains_) {
    uint64_t previous = 0;
    for (auto& segment : chain.second.segments) {
      if (!segment.posted) {
        env_.log.error(env_.cycle(), "test", "line 0x%llx of ID %d never posted",
                       static_cast<unsigned long long>(segment.line), chain.first);
        continue;
      }
      // the line may start counting once its beat is in, the chain ahead has posted and the
      // line's earlier tracker, on any ID, has posted
      uint64_t t0 = std::max({segment.beat + 2, previous + 1, segment.line_free ? segment.line_free + 2 : 0});
      uint64_t taken = segment.shown > t0 ? segment.shown - t0 : 0;
      worst_ = std::max(worst_, taken);
      crossed_ += segment.crossed;
      if (taken > bound + commit_to_post + extra) {
        env_.log.error(env_.cycle(), "test", "line 0x%llx of ID %d shown %llu cycles after it could start; bound %llu + %llu + %llu",
                       static_cast<unsigned long long>(segment.line), chain.first, static_cast<unsigned long long>(taken),
                       static_cast<unsigned long long>(bound), static_cast<unsigned long long>(commit_to_post),
                       static_cast<unsigned long long>(extra));
      }
      previous = segment.posted;
    }
  }
  note(env_, "worst write %llu cycles from its start, bound %llu + %llu (L=%llu)", static_cast<unsigned long long>(worst_),
       static_cast<unsigned long long>(bound), static_cast<unsigned long long>(commit_to_post),
       static_cast<unsigned long long>(latency));
}

CutCheck::CutCheck(Env& env) : env_(env) {
  env_.axi.aw_hooks.push_back([this](uint64_t, const WriteBurst& burst) {
    const AwEvent& aw = burst.aw;
    auto lanes = beat_lanes(aw.addr, aw.len, aw.size, aw.burst);
    for (size_t beat = 0; beat < lanes.size();) {
      size_t end = beat + 1;
      while (end < lanes.size() && lanes[end].line == lanes[beat].line) end++;
      Segment segment{aw.id, lanes[beat].line, end - beat};
      segment.stash = stash_enabled_ && (aw.user >> kAwuserStash & 1);
      segment.core = aw.user >> kAwuserCoreLsb & (kNumCores - 1);
      segment.relaxed = aw.user >> kAwuserRelaxed & 1;
      size_t index = segments_.size();
      segments_.push_back(segment);
      w_order_.push_back(index);
      open_by_id_[aw.id].insert(index);
      open_by_line_[segment.line].push_back(index);
      beat = end;
    }
  });

  env_.axi.w_hooks.push_back([this](uint64_t cycle, const WriteBurst& burst, size_t beat) {
    if (w_order_.empty()) {
      env_.log.error(cycle, "cut", "W beat taken with no segment waiting; beats ahead of their AW are not followed");
      return;
    }
    size_t index = w_order_.front();
    Segment& segment = segments_[index];
    segment.strobes |= burst.beats[beat].strb;
    segment.poison = segment.poison || burst.beats[beat].poison;
    if (--segment.beats_left > 0) return;
    w_order_.pop_front();
    last_beats_.push_back({index, cycle});
  });

  env_.home.grant_hooks.push_back([this](uint64_t cycle, uint64_t line, int tag, int op) {
    granted_[tag] = Grant{line, cycle, op};
  });
  env_.home.snoop_hooks.push_back([this](uint64_t cycle, uint64_t line, int) { snoops_[line].push_back(cycle); });

  // the home sees the writes of one line in allocation order, whatever their IDs
  env_.home.post_hooks.push_back([this](uint64_t cycle, const WdEvent& event, uint64_t shown) {
    auto grant = granted_.find(event.tag);
    if (grant != granted_.end() && grant->second.line == event.line) granted_.erase(grant);
    auto open = open_by_line_.find(event.line);
    if (open == open_by_line_.end() || open->second.empty()) return;
    size_t index = open->second.front();
    open->second.pop_front();
    if (open->second.empty()) open_by_line_.erase(open);
    open_by_id_[segments_[index].id].erase(index);
    if (waiting_.erase(index)) judge_post(cycle, event, shown, index);
  });

  // every handshake of a cycle is in once the next cycle starts
  env_.tickers.push_back([this](uint64_t cycle) { judge_beats(cycle); });

  env_.reset_hooks.push_back([this](uint64_t) {
    for (size_t index : waiting_) {
      Result& result = results_[segments_[index].result];
      result.qualified = false;
      result.missed = "dropped by reset";
    }
    waiting_.clear();
    w_order_.clear();
    open_by_id_.clear();
    open_by_line_.clear();
    granted_.clear();
    snoops_.clear();
    last_beats_.clear();
  });
}

void CutCheck::judge_beats(uint64_t cycle) {
  if (last_beats_.empty() || env_.in_reset()) return;
  const Ports& pins = env_.ports();
  bool inbound = (pins.i_hp_rsp_valid && pins.o_hp_rsp_ready) || (pins.i_hp_rd_valid && pins.o_hp_rd_ready);
  for (auto [index, beat] : last_beats_) {
    Segment& segment = segments_[index];
    if (segment.strobes != kFullMask) continue;
    segment.result = static_cast<int>(results_.size());
    results_.push_back(Result());
    Result& result = results_.back();
    result.line = segment.line;
    result.id = segment.id;
    result.beat = beat;
    if (beat + 1 != cycle) {
      result.missed = "last beat not seen in the cycle after it";
      env_.log.error(cycle, "cut", "last beat of line 0x%llx in cycle %llu judged late",
                     static_cast<unsigned long long>(segment.line), static_cast<unsigned long long>(beat));
      continue;
    }
    result.missed = conditions(segment, beat, inbound, result);
    result.qualified = result.missed.empty();
    if (result.qualified) waiting_.insert(index);
  }
  last_beats_.clear();
}

std::string CutCheck::conditions(const Segment& segment, uint64_t beat, bool inbound, Result& result) {
  char text[160];
  auto line_hex = [](uint64_t line) { return static_cast<unsigned long long>(line); };
  auto cycle_of = [](uint64_t cycle) { return static_cast<unsigned long long>(cycle); };
  const auto& chain = open_by_id_[segment.id];
  size_t index = static_cast<size_t>(&segment - segments_.data());
  if (*chain.begin() != index) {
    const Segment& earlier = segments_[*chain.begin()];
    snprintf(text, sizeof(text), "line 0x%llx, earlier on ID %d, not posted", line_hex(earlier.line), segment.id);
    return text;
  }
  if (open_by_line_[segment.line].front() != index) return "an earlier write of the line not posted";

  int tag = -1;
  for (const auto& [each, grant] : granted_) {
    if (grant.line == segment.line) tag = each;
  }
  if (tag < 0) return "not granted before its last beat";
  const Grant& own = granted_[tag];
  result.grant = own.cycle;
  if (own.op != kReqOwn) return "granted by GRANT_D";
  if (own.cycle >= beat) return "granted in its last-beat cycle";
  for (const auto& [each, grant] : granted_) {
    if (each == tag || later_in_chain(segment, index, grant.line)) continue;
    snprintf(text, sizeof(text), "line 0x%llx, granted in cycle %llu, not posted", line_hex(grant.line),
             cycle_of(grant.cycle));
    return text;
  }
  if (inbound) return "GRANT, GRANT_D or RD_DATA handshaken in its last-beat cycle";
  return snooped_since(segment.line, own.cycle);
}

// the first snoop of the line from its grant on, empty if none
std::string CutCheck::snooped_since(uint64_t line, uint64_t grant) const {
  auto snooped = snoops_.find(line);
  if (snooped == snoops_.end()) return "";
  for (uint64_t cycle : snooped->second) {
    if (cycle < grant) continue;
    char text[64];
    snprintf(text, sizeof(text), "snooped in cycle %llu", static_cast<unsigned long long>(cycle));
    return text;
  }
  return "";
}

// a later line of the same ID without the relaxed bit cannot commit ahead of the line
bool CutCheck::later_in_chain(const Segment& segment, size_t index, uint64_t line) {
  auto open = open_by_line_.find(line);
  if (open == open_by_line_.end() || open->second.empty()) return false;
  const Segment& other = segments_[open->second.front()];
  return other.id == segment.id && open->second.front() > index && !other.relaxed;
}

void CutCheck::judge_post(uint64_t cycle, const WdEvent& event, uint64_t shown, size_t index) {
  const Segment& segment = segments_[index];
  Result& result = results_[segment.result];
  result.shown = shown;
  result.posted = cycle;
  std::string snooped = snooped_since(segment.line, result.grant);
  if (!snooped.empty()) {
    result.qualified = false;
    result.missed = snooped;
    return;
  }
  qualified_++;
  if (shown > result.beat + kBound) {
    env_.log.error(cycle, "cut",
                   "line 0x%llx of ID %d met the cut-through conditions: last W beat in cycle %llu, %s shown in "
                   "cycle %llu, %llu cycles after, bound %llu",
                   static_cast<unsigned long long>(segment.line), segment.id,
                   static_cast<unsigned long long>(result.beat), wd_name(event.op),
                   static_cast<unsigned long long>(shown), static_cast<unsigned long long>(shown - result.beat),
                   static_cast<unsigned long long>(kBound));
  } else {
    in_time_++;
  }

  bool stash = segment.stash && !segment.poison;
  if (stash && (event.op != kWdStash || event.core != segment.core)) {
    env_.log.error(cycle, "cut", "line 0x%llx written as %s to core %d, WR_STASH to core %d expected",
                   static_cast<unsigned long long>(segment.line), wd_name(event.op), event.core, segment.core);
  }
  if (segment.poison && event.op != kWdWb) {
    env_.log.error(cycle, "cut", "poisoned line 0x%llx written as %s", static_cast<unsigned long long>(segment.line),
                   wd_name(event.op));
  }
}

void CutCheck::finish() {
  judge_beats(env_.cycle());
  for (size_t index : waiting_) {
    const Segment& segment = segments_[index];
    Result& result = results_[segment.result];
    std::string snooped = snooped_since(segment.line, result.grant);
    if (!snooped.empty()) {
      result.qualified = false;
      result.missed = snooped;
      continue;
    }
    qualified_++;
    env_.log.error(env_.cycle(), "cut",
                   "line 0x%llx of ID %d met the cut-through conditions at its last W beat in cycle %llu and was "
                   "never written",
                   static_cast<unsigned long long>(segment.line), segment.id,
                   static_cast<unsigned long long>(result.beat));
  }
  waiting_.clear();
}

void snoop_after_grant(Env& env, std::map<uint64_t, int>& delays, int agent) {
  // the home grants an uncontended request exactly its latency after the handshake
  env.home.request_hooks.push_back([&env, &delays, agent](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce) return;
    auto it = delays.find(event.line);
    if (it == delays.end()) return;
    env.agents.read_at(agent, event.line, cycle + env.home.config().grant_latency + it->second);
    delays.erase(it);
  });
}

// a few whole lines, one partial line, and reads of all of them
TB_TEST(t_smoke, 200000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0x10000;

  axi.write(axi.make_lines(1, base, 1, 0, rng));
  axi.write(axi.make_lines(1, base + 1, 2, 0, rng));
  axi.write(axi.make_lines(2, base + 4, 4, 0, rng));
  WriteBurst partial = axi.make_write(3, addr_of(base + 8) + 16, 0, 4, kBurstIncr, 0, rng);
  partial.aw.lock = true;
  axi.write(std::move(partial));
  wait_b(env, 4);

  axi.read(read_of(1, addr_of(base), 2));
  axi.read(read_of(2, addr_of(base + 4), 3));
  ArEvent exclusive = read_of(3, addr_of(base + 8), 0);
  exclusive.lock = true;
  axi.read(exclusive);
  settle(env);

  const HomeStats& stats = env.home.stats();
  expect(env, stats.writes == 8, "%llu lines posted, expected 8", static_cast<unsigned long long>(stats.writes));
  expect(env, env.axi.r_beats() == 8, "%llu R beats, expected 8", static_cast<unsigned long long>(env.axi.r_beats()));
  note(env, "%llu lines posted, %llu R beats", static_cast<unsigned long long>(stats.writes),
       static_cast<unsigned long long>(env.axi.r_beats()));
}

}  // namespace tb
