#include <deque>
#include <map>
#include <set>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kLowerHalf = 0x00000000ffffffffull;
constexpr uint64_t kUpperHalf = 0xffffffff00000000ull;
constexpr int kAgent = 5;

uint32_t counter_lo(int counter) { return kRegCntBase + kCntStride * counter; }

bool same_bytes(const Line& a, const Line& b, uint64_t mask) {
  for (int i = 0; i < kLineBytes; i++) {
    if ((mask >> i & 1) && a[i] != b[i]) return false;
  }
  return true;
}

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// host-port history of one line, failing a write and a loss of the same grant
class LineLog {
 public:
  struct Request {
    uint64_t cycle;
    int op;
  };
  struct Grant {
    uint64_t cycle;
    int op;
  };
  struct Answer {
    uint64_t cycle;
    uint64_t snoop;
    int op;
  };
  struct Post {
    uint64_t cycle;
    WdEvent event;
  };

  LineLog(Env& env, uint64_t line) : env_(env), line_(line) {
    env.home.request_hooks.push_back([this](uint64_t cycle, const ReqEvent& event) {
      if (event.line != line_ || event.op == kReqRdOnce) return;
      requests.push_back({cycle, event.op});
    });
    env.home.grant_hooks.push_back([this](uint64_t cycle, uint64_t line, int, int op) {
      if (line != line_) return;
      grants.push_back({cycle, op});
      lost_ = false;
      posted_ = false;
    });
    env.home.snoop_hooks.push_back([this](uint64_t cycle, uint64_t line, int) {
      if (line != line_) return;
      snoops.push_back(cycle);
      open_.push_back(cycle);
    });
    env.home.answer_hooks.push_back([this](uint64_t cycle, uint64_t line, int op) {
      if (line != line_) return;
      uint64_t snoop = 0;
      if (!open_.empty()) {
        snoop = open_.front();
        open_.pop_front();
      }
      answers.push_back({cycle, snoop, op});
      if (op == kSrInv || op == kSrInvData) {
        expect(env_, !posted_, "line 0x%llx answered %s at cycle %llu after its write of the same grant", ull(line_),
               sr_name(op), ull(cycle));
        lost_ = true;
      }
    });
    env.home.post_hooks.push_back([this](uint64_t cycle, const WdEvent& event, uint64_t) {
      if (event.line != line_) return;
      posts.push_back({cycle, event});
      expect(env_, !lost_, "line 0x%llx written at cycle %llu after a loss of the same grant", ull(line_), ull(cycle));
      posted_ = true;
    });
  }

  int losses() const {
    int count = 0;
    for (const auto& answer : answers) count += answer.op == kSrInv || answer.op == kSrInvData;
    return count;
  }

  std::vector<Request> requests;
  std::vector<Grant> grants;
  std::vector<uint64_t> snoops;
  std::vector<Answer> answers;
  std::vector<Post> posts;

 private:
  Env& env_;
  uint64_t line_;
  std::deque<uint64_t> open_;
  bool lost_ = false;
  bool posted_ = false;
};

// snoop responses with their data, taken from the pins of the cycle before
struct ResponseTap {
  struct Seen {
    uint64_t cycle;
    SrEvent event;
  };
  std::vector<Seen> seen;

  explicit ResponseTap(Env& env) {
    env.tickers.push_back([this, &env](uint64_t cycle) {
      const Ports& pins = env.ports();
      if (cycle == 0 || env.in_reset() || !pins.o_hp_sr_valid || !pins.i_hp_sr_ready) return;
      seen.push_back({cycle - 1, SrEvent{pins.o_hp_sr_op, pins.o_hp_sr_tag, pins.o_hp_sr_poison != 0, pins.o_hp_sr_data}});
    });
  }
};

}  // namespace

// grant and snoop of one line in one cycle, W sent only after the answer
TB_TEST(t_model_grant_snoop_same_cycle, 200000) {
  start(env);
  const uint64_t base = 0xF00000;
  const int rounds = 4;
  std::set<uint64_t> first_request;
  std::set<uint64_t> answered;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce || event.line < base || event.line >= base + 4 * rounds) return;
    if (!first_request.insert(event.line).second) return;
    // queued behind the OWN, so the home presents the snoop in the grant's cycle
    env.agents.read_at(kAgent, event.line, cycle + 1);
  });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int) { answered.insert(line); });
  env.axi.w_gate = [&](uint64_t, const WriteBurst& burst, size_t) {
    uint64_t line = line_of(burst.aw.addr);
    return line < base || line >= base + 4 * rounds || answered.count(line) > 0;
  };

  std::deque<LineLog> logs;
  int same_cycle = 0;
  for (int round = 0; round < rounds; round++) {
    uint64_t line = base + 4 * round;
    LineLog& log = logs.emplace_back(env, line);
    WriteBurst burst = env.axi.make_lines(0, line, 1, 0, env.rng);
    Line device = burst.beats[0].data;
    env.axi.write(std::move(burst));
    wait_b(env, round + 1);
    env.drain(20000);

    bool paired = !log.grants.empty() && !log.snoops.empty() && log.grants[0].cycle == log.snoops[0];
    same_cycle += paired;
    expect(env, paired, "line 0x%llx: first snoop at cycle %llu, first grant at cycle %llu", ull(line),
           ull(log.snoops.empty() ? 0 : log.snoops[0]), ull(log.grants.empty() ? 0 : log.grants[0].cycle));
    if (log.answers.empty() || log.requests.size() < 2 || log.posts.size() != 1) {
      expect(env, false, "line 0x%llx: %zu answers, %zu requests, %zu writes (expected 1, 2, 1)", ull(line),
             log.answers.size(), log.requests.size(), log.posts.size());
      continue;
    }
    const auto& answer = log.answers[0];
    expect(env, answer.op == kSrInv, "line 0x%llx: snoop in the grant's cycle answered %s, expected INV", ull(line),
           sr_name(answer.op));
    expect(env, answer.cycle == answer.snoop + 3, "line 0x%llx: answer at cycle %llu, snoop at cycle %llu (3 expected)",
           ull(line), ull(answer.cycle), ull(answer.snoop));
    expect(env, log.requests[1].op == kReqOwn && log.requests[1].cycle > answer.cycle,
           "line 0x%llx: second request %s at cycle %llu, INV accepted at cycle %llu", ull(line),
           req_name(log.requests[1].op), ull(log.requests[1].cycle), ull(answer.cycle));
    const WdEvent& post = log.posts[0].event;
    expect(env, log.grants.size() == 2 && log.posts[0].cycle > log.grants[1].cycle,
           "line 0x%llx: %zu grants, write at cycle %llu", ull(line), log.grants.size(), ull(log.posts[0].cycle));
    expect(env, post.op == kWdWb && post.be == kFullMask && post.data == device,
           "line 0x%llx: write %s be %016llx, data %s the device's", ull(line), wd_name(post.op), ull(post.be),
           post.data == device ? "equal to" : "other than");
    expect(env, env.home.memory(line) == device, "line 0x%llx: memory does not hold the device data", ull(line));
  }
  env.axi.w_gate = nullptr;
  settle(env);
  expect(env, same_cycle > 0, "a snoop in the grant's cycle was seen %d times", same_cycle);
  note(env, "a snoop in the grant's cycle was seen %d times of %d, each answered INV 3 cycles later", same_cycle,
       rounds);
}

// merged partial line granted with GRANT_D and snooped 0 to 9 cycles after the grant
// the case puts the W beat in the GRANT_D cycle, but the bridge presents OWN_D only after the
// segment's W beat, so W is held until the OWN_D or 40 cycles after AW and lands before the
// grant. The decision cycle that meets the first head-ready report is internal, so the snoop
// is swept from the grant's cycle past the commit (2 cycles for a merged line) up to the write,
// and the last loss must sit right before the first WB_PEND (Benitoite-IOCB interface, Commit
// bound under a hammering agent, H).
TB_TEST(t_model_loss_then_commit, 300000) {
  start(env);
  const uint64_t base = 0xF10000;
  const int offsets = 9;
  const int repeats = 2;
  const int latency = env.home.config().grant_latency;
  const uint64_t w_wait = 40;
  std::map<uint64_t, uint64_t> aw_cycle;
  std::map<uint64_t, uint64_t> request_cycle;
  std::map<uint64_t, int> offset_of;
  env.axi.aw_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst) { aw_cycle[line_of(burst.aw.addr)] = cycle; });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    auto it = offset_of.find(event.line);
    if (event.op == kReqRdOnce || it == offset_of.end() || request_cycle.count(event.line)) return;
    // an idle home grants exactly its latency after the handshake
    request_cycle[event.line] = cycle;
    env.agents.read_at(kAgent, event.line, cycle + latency + it->second);
  });
  env.axi.w_gate = [&](uint64_t cycle, const WriteBurst& burst, size_t) {
    uint64_t line = line_of(burst.aw.addr);
    auto request = request_cycle.find(line);
    if (request != request_cycle.end()) return cycle >= request->second + latency;
    auto aw = aw_cycle.find(line);
    return aw != aw_cycle.end() && cycle >= aw->second + w_wait;
  };
  std::map<uint64_t, uint64_t> w_cycle;
  env.axi.w_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst, size_t) { w_cycle[line_of(burst.aw.addr)] = cycle; });

  std::deque<LineLog> logs;
  int exact[offsets] = {};
  int answers[offsets][4] = {};
  int w_in_grant = 0;
  int w_first = 0;
  int round = 0;
  for (int repeat = 0; repeat < repeats; repeat++) {
    for (int offset = 0; offset < offsets; offset++) {
      uint64_t line = base + 4 * round;
      LineLog& log = logs.emplace_back(env, line);
      offset_of[line] = offset;
      env.axi.write(env.axi.make_write(0, addr_of(line), 0, 5, kBurstIncr, 0, env.rng));
      round++;
      wait_b(env, round);
      env.drain(20000);

      if (log.grants.empty() || log.snoops.empty() || log.answers.empty() || log.posts.empty()) {
        expect(env, false, "line 0x%llx: %zu grants, %zu snoops, %zu answers, %zu writes", ull(line), log.grants.size(),
               log.snoops.size(), log.answers.size(), log.posts.size());
        continue;
      }
      uint64_t grant = log.grants[0].cycle;
      expect(env, log.grants[0].op == kReqOwnD, "line 0x%llx: first grant is not GRANT_D", ull(line));
      w_in_grant += w_cycle[line] == grant;
      w_first += w_cycle[line] < log.requests[0].cycle;
      bool placed = w_cycle[line] <= grant && log.snoops[0] == grant + offset;
      exact[offset] += placed;
      expect(env, placed, "line 0x%llx: GRANT_D at %llu, W beat at %llu, snoop at %llu (offset %d)", ull(line), ull(grant),
             ull(w_cycle[line]), ull(log.snoops[0]), offset);
      int op = log.answers[0].op;
      answers[offset][op]++;
      if (op == kSrInvData) {
        expect(env, log.grants.size() == 2 && log.grants[1].op == kReqOwnD && log.posts[0].cycle > log.grants[1].cycle,
               "line 0x%llx: INV_DATA, then %zu grants and the write at cycle %llu", ull(line), log.grants.size(),
               ull(log.posts[0].cycle));
      } else if (op == kSrWbPend) {
        expect(env, log.grants.size() == 1 && log.posts.size() == 1,
               "line 0x%llx: WB_PEND, then %zu grants and %zu writes", ull(line), log.grants.size(), log.posts.size());
      } else {
        expect(env, op == kSrMiss && log.posts[0].cycle <= log.snoops[0],
               "line 0x%llx: snoop at %llu answered %s, write at %llu", ull(line), ull(log.snoops[0]), sr_name(op),
               ull(log.posts[0].cycle));
      }
      expect(env, log.posts.size() == 1, "line 0x%llx written %zu times", ull(line), log.posts.size());
    }
  }
  env.axi.w_gate = nullptr;
  settle(env);
  char text[1024];
  int used = 0;
  int boundary = 0;
  for (int offset = 0; offset < offsets; offset++) {
    expect(env, exact[offset] > 0, "a snoop at g+%d of a GRANT_D with the data in was seen %d times", offset, exact[offset]);
    if (offset + 1 < offsets) boundary += answers[offset][kSrInvData] > 0 && answers[offset + 1][kSrWbPend] > 0;
    used += snprintf(text + used, sizeof(text) - used, " %d/%d/%d", answers[offset][kSrInvData],
                     answers[offset][kSrWbPend], answers[offset][kSrMiss]);
  }
  expect(env, boundary > 0, "a loss one cycle before a WB_PEND offset was seen %d times", boundary);
  note(env, "INV_DATA/WB_PEND/MISS for a snoop at g+0..g+%d:%s; a loss one cycle before a WB_PEND offset was seen %d "
       "times; W beat ahead of OWN_D in %d of %d rounds and in the GRANT_D cycle in %d (nearest sequence)",
       offsets - 1, text, boundary, w_first, round, w_in_grant);
}

// a merge of old data is dropped by a loss and the next GRANT_D merges the agent's bytes
// an older full line on the same ID is granted late (home latency raised for its request
// only), so line A holds its merge without committing. The merge itself is not visible
// at the ports, so the snoop comes 8 cycles after the GRANT_D.
TB_TEST(t_model_merge_cleared_by_loss, 200000) {
  start(env);
  const uint64_t older = 0xF20000;
  const uint64_t line = 0xF20004;
  HomeConfig& home = env.home.config();
  const int latency = home.grant_latency;
  Line old_data;
  env.rng.fill(old_data);
  env.home.preload(line, old_data, false);
  Line agent_data;
  env.rng.fill(agent_data);
  for (int i = 32; i < kLineBytes; i++) {
    if (agent_data[i] == old_data[i]) agent_data[i] ^= 0x5a;
  }

  LineLog log(env, line);
  ResponseTap tap(env);
  uint64_t restore_at = 0;
  uint64_t older_grant = 0;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line != older || event.op == kReqRdOnce || restore_at) return;
    home.grant_latency = 500;
    restore_at = cycle + 2;
  });
  env.tickers.push_back([&](uint64_t cycle) {
    if (restore_at && cycle >= restore_at) home.grant_latency = latency;
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t granted, int, int) {
    if (granted == older) older_grant = cycle;
  });

  // write data held from the first GRANT_D of A to its second
  size_t hold = home.wd_hold.size();
  uint64_t agent_write = 0;
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t granted, int, int op) {
    if (granted != line || op != kReqOwnD) return;
    if (log.grants.size() == 1) {
      home.wd_hold.push_back({cycle, 100000});
      env.agents.own_at(9, line, kUpperHalf, agent_data, cycle + 8,
                        [&](uint64_t done, const Line&, bool) { agent_write = done; });
    } else if (log.grants.size() == 2 && hold < home.wd_hold.size()) {
      home.wd_hold[hold].cycles = cycle + 1 - home.wd_hold[hold].start;
    }
  });
  int upper_checked = 0;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    if (event.line != line || !agent_write) return;
    upper_checked++;
    expect(env, same_bytes(env.home.memory(line), agent_data, kUpperHalf), "memory of line 0x%llx lost the agent's upper half",
           ull(line));
  });

  env.axi.write(env.axi.make_lines(0, older, 1, 0, env.rng));
  WriteBurst partial = env.axi.make_write(0, addr_of(line), 0, 5, kBurstIncr, 0, env.rng);
  Line device = partial.beats[0].data;
  env.axi.write(std::move(partial));
  wait_b(env, 2, 50000);
  settle(env);

  int merged_losses = 0;
  for (const auto& answer : log.answers) {
    if (answer.op == kSrInvData && !log.grants.empty() && answer.snoop >= log.grants[0].cycle + 8) merged_losses++;
  }
  expect(env, log.answers.size() == 1 && log.answers[0].op == kSrInvData, "line 0x%llx: %zu answers, first %s (INV_DATA expected)",
         ull(line), log.answers.size(), log.answers.empty() ? "none" : sr_name(log.answers[0].op));
  const ResponseTap::Seen* response = nullptr;
  for (const auto& seen : tap.seen) {
    if (seen.event.op == kSrInvData) response = &seen;
  }
  expect(env, response && response->event.data == old_data && !response->event.poison,
         "INV_DATA %s the old data X, poison %d", response && response->event.data == old_data ? "carries" : "does not carry",
         response ? response->event.poison : -1);
  expect(env, log.grants.size() == 2 && log.grants[1].op == kReqOwnD && agent_write && log.grants[1].cycle > agent_write,
         "line 0x%llx: %zu grants, agent wrote at cycle %llu", ull(line), log.grants.size(), ull(agent_write));
  expect(env, older_grant > (log.grants.empty() ? 0 : log.grants.back().cycle),
         "the older line was granted at cycle %llu, before A's last GRANT_D", ull(older_grant));
  if (log.posts.size() == 1) {
    const WdEvent& post = log.posts[0].event;
    expect(env, post.op == kWdWb && post.be == kFullMask && same_bytes(post.data, device, kLowerHalf) &&
                    same_bytes(post.data, agent_data, kUpperHalf),
           "line 0x%llx: write %s be %016llx data %s", ull(line), wd_name(post.op), ull(post.be), hex_line(post.data).c_str());
  } else {
    expect(env, false, "line 0x%llx written %zu times", ull(line), log.posts.size());
  }
  expect(env, same_bytes(env.home.memory(line), device, kLowerHalf) && same_bytes(env.home.memory(line), agent_data, kUpperHalf),
         "memory of line 0x%llx is %s", ull(line), hex_line(env.home.memory(line)).c_str());
  expect(env, merged_losses > 0 && upper_checked > 0, "INV_DATA 8 cycles after the GRANT_D was seen %d times", merged_losses);
  note(env, "INV_DATA 8 cycles after the GRANT_D was seen %d times; the re-grant was merged with the agent's half",
       merged_losses);
}

// three single-beat bursts of one line with AW in consecutive cycles, on one ID and on three
// allocation in consecutive cycles is internal, so consecutive AW handshakes stand for it
TB_TEST(t_model_same_line_back_to_back, 300000) {
  start(env);
  env.home.config().grant_latency = 20;
  const uint64_t base = 0xF30000;
  const int rounds = 6;
  std::vector<uint64_t> aw_cycles;
  env.axi.aw_hooks.push_back([&](uint64_t cycle, const WriteBurst&) { aw_cycles.push_back(cycle); });
  std::vector<int> b_resp;
  env.axi.b_hooks.push_back([&](uint64_t, int, int resp) { b_resp.push_back(resp); });

  // one holder per line, upgrade aside
  std::map<uint64_t, int> holder;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce) return;
    auto it = holder.find(event.line);
    expect(env, it == holder.end() || it->second == event.tag, "line 0x%llx: %s from tracker %d at cycle %llu while tracker %d holds or requests it",
           ull(event.line), req_name(event.op), event.tag, ull(cycle), it == holder.end() ? -1 : it->second);
    holder[event.line] = event.tag;
  });
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) { holder.erase(event.line); });

  std::deque<LineLog> logs;
  int consecutive = 0;
  for (int round = 0; round < rounds; round++) {
    bool one_id = round % 2 == 0;
    uint64_t line = base + 4 * round;
    LineLog& log = logs.emplace_back(env, line);
    aw_cycles.clear();
    b_resp.clear();
    uint64_t b_before = env.axi.b_seen();
    Line pieces[3];
    for (int k = 0; k < 3; k++) {
      WriteBurst burst = env.axi.make_write(one_id ? 0 : k, addr_of(line) + 16 * k, 0, 4, kBurstIncr, 0, env.rng);
      pieces[k] = burst.beats[0].data;
      env.axi.write(std::move(burst));
    }
    wait_b(env, b_before + 3);
    env.drain(20000);

    bool tight = aw_cycles.size() == 3 && aw_cycles[1] == aw_cycles[0] + 1 && aw_cycles[2] == aw_cycles[1] + 1;
    consecutive += tight;
    expect(env, tight, "line 0x%llx: AW handshakes not in three consecutive cycles", ull(line));
    expect(env, log.requests.size() == 3 && log.posts.size() == 3 && log.grants.size() == 3,
           "line 0x%llx: %zu requests, %zu grants, %zu writes (3 each expected)", ull(line), log.requests.size(),
           log.grants.size(), log.posts.size());
    for (size_t k = 0; k < log.posts.size() && k < 3; k++) {
      const WdEvent& post = log.posts[k].event;
      for (size_t j = 0; j <= k; j++) {
        uint64_t mask = 0xffffull << (16 * j);
        expect(env, same_bytes(post.data, pieces[j], mask) && (post.be & mask) == mask,
               "line 0x%llx: write %zu lacks piece %zu of allocation order", ull(line), k, j);
      }
      if (k + 1 < log.requests.size()) {
        expect(env, log.requests[k + 1].cycle > log.posts[k].cycle, "line 0x%llx: request %zu at cycle %llu before write %zu at %llu",
               ull(line), k + 1, ull(log.requests[k + 1].cycle), k, ull(log.posts[k].cycle));
      }
    }
    for (int k = 0; k < 3; k++) {
      expect(env, same_bytes(env.home.memory(line), pieces[k], 0xffffull << (16 * k)),
             "line 0x%llx: memory lacks piece %d", ull(line), k);
    }
    if (one_id) {
      bool okay = b_resp.size() == 3;
      for (int resp : b_resp) okay = okay && resp == kRespOkay;
      expect(env, okay, "line 0x%llx: %zu B responses, not all OKAY", ull(line), b_resp.size());
    }
  }
  settle(env);
  expect(env, consecutive > 0, "three AW of one line in consecutive cycles were seen %d times", consecutive);
  note(env, "three AW of one line in consecutive cycles were seen %d times of %d (one ID and three IDs)", consecutive,
       rounds);
}

// full line snooped in the cycle of its W beat and one and two cycles after it
TB_TEST(t_model_snoop_blocks_commit, 300000) {
  start(env);
  const uint64_t base = 0xF40000;
  const int offsets = 3;
  const int repeats = 2;
  const int latency = env.home.config().grant_latency;
  const int w_delay = 3;
  std::map<uint64_t, uint64_t> w_open;
  std::map<uint64_t, int> offset_of;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    auto it = offset_of.find(event.line);
    if (event.op == kReqRdOnce || it == offset_of.end() || w_open.count(event.line)) return;
    w_open[event.line] = cycle + latency + w_delay;
    env.agents.read_at(kAgent, event.line, cycle + latency + w_delay + it->second);
  });
  env.axi.w_gate = [&](uint64_t cycle, const WriteBurst& burst, size_t) {
    auto it = w_open.find(line_of(burst.aw.addr));
    return it != w_open.end() && cycle >= it->second;
  };
  std::map<uint64_t, uint64_t> w_cycle;
  env.axi.w_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst, size_t) { w_cycle[line_of(burst.aw.addr)] = cycle; });

  std::deque<LineLog> logs;
  int exact[offsets] = {};
  int answers[offsets][4] = {};
  int round = 0;
  for (int repeat = 0; repeat < repeats; repeat++) {
    for (int offset = 0; offset < offsets; offset++) {
      uint64_t line = base + 4 * round;
      LineLog& log = logs.emplace_back(env, line);
      offset_of[line] = offset;
      env.axi.write(env.axi.make_lines(0, line, 1, 0, env.rng));
      round++;
      wait_b(env, round);
      env.drain(20000);

      if (log.grants.empty() || log.snoops.empty() || log.answers.empty() || log.posts.empty()) {
        expect(env, false, "line 0x%llx: %zu grants, %zu snoops, %zu answers, %zu writes", ull(line), log.grants.size(),
               log.snoops.size(), log.answers.size(), log.posts.size());
        continue;
      }
      bool placed = w_cycle[line] > log.grants[0].cycle && log.snoops[0] == w_cycle[line] + offset;
      exact[offset] += placed;
      expect(env, placed, "line 0x%llx: GRANT at %llu, W beat at %llu, snoop at %llu (offset %d)", ull(line),
             ull(log.grants[0].cycle), ull(w_cycle[line]), ull(log.snoops[0]), offset);
      int op = log.answers[0].op;
      answers[offset][op]++;
      if (op == kSrInv) {
        expect(env, log.grants.size() == 2 && log.posts[0].cycle > log.grants[1].cycle,
               "line 0x%llx: INV, then %zu grants and the write at cycle %llu", ull(line), log.grants.size(),
               ull(log.posts[0].cycle));
      } else if (op == kSrWbPend) {
        expect(env, log.grants.size() == 1, "line 0x%llx: WB_PEND, then %zu grants", ull(line), log.grants.size());
      } else {
        expect(env, op == kSrMiss && log.posts[0].cycle <= log.snoops[0],
               "line 0x%llx: snoop at %llu answered %s, write at %llu", ull(line), ull(log.snoops[0]), sr_name(op),
               ull(log.posts[0].cycle));
      }
      expect(env, log.posts.size() == 1, "line 0x%llx written %zu times", ull(line), log.posts.size());
    }
  }
  env.axi.w_gate = nullptr;
  settle(env);
  char text[512];
  int used = 0;
  for (int offset = 0; offset < offsets; offset++) {
    expect(env, exact[offset] > 0, "a snoop %d cycles after the W beat was seen %d times", offset, exact[offset]);
    used += snprintf(text + used, sizeof(text) - used, " w+%d: %d INV %d WB_PEND %d MISS (exact %d);", offset,
                     answers[offset][kSrInv], answers[offset][kSrWbPend], answers[offset][kSrMiss], exact[offset]);
  }
  note(env, "snoop against the W beat of a granted full line:%s", text);
}

// two losses to snoops one cycle after each grant, then the starved GRANT meets a snoop in its
// cycle (offset 0) or in the next (offset 1), where the starved line commits
static void starved_grant_snoop(Env& env, int offset, uint64_t base) {
  start(env);
  HomeConfig& home = env.home.config();
  home.agent_hold = 20;
  home.recall_latency = 20;
  BoundCheck bound(env, {0});

  struct Variant {
    const char* name;
    int size;
    int offset;
    uint64_t strb;
  };
  const Variant variants[] = {
      {"full strobes", 6, 0, kFullMask},
      {"covered with holes", 6, 0, 0x00ff00ff00ff00ffull},
      {"32 bytes, not covered", 5, 32, kUpperHalf},
  };
  std::deque<LineLog> logs;
  std::deque<int> starved_requests;
  int starved_pairs = 0;
  int round = 0;
  for (const Variant& variant : variants) {
    uint64_t line = base + 4 * round;
    LineLog& log = logs.emplace_back(env, line);
    int& starved_request = starved_requests.emplace_back(-1);
    env.home.grant_hooks.push_back([&env, &log, &starved_request, line, offset](uint64_t cycle, uint64_t granted, int, int) {
      bool lost = log.losses() < 2 && starved_request < 0;
      bool starved = offset == 1 && starved_request >= 0;
      if (granted == line && (lost || starved)) env.agents.own_at(kAgent, line, 0, Line{}, cycle + 1);
    });
    env.home.request_hooks.push_back([&env, &log, &starved_request, line, offset](uint64_t cycle, const ReqEvent& event) {
      if (event.line != line || event.op == kReqRdOnce || log.losses() < 2 || starved_request >= 0) return;
      starved_request = event.op;
      // queued behind the OWN, so the snoop comes with the grant
      if (offset == 0) env.agents.own_at(kAgent, line, 0, Line{}, cycle + 1);
    });

    uint32_t starve_before = env.apb_read(counter_lo(kCntStarve));
    WriteBurst burst = env.axi.make_write(0, addr_of(line) + variant.offset, 0, variant.size, kBurstIncr, 0, env.rng);
    burst.beats[0].strb = variant.strb;
    env.axi.write(std::move(burst));
    round++;
    wait_b(env, round, 50000);
    env.drain(20000);

    uint32_t starve_after = env.apb_read(counter_lo(kCntStarve));
    uint32_t status = env.apb_read(kRegIrqStatus);
    expect(env, starve_after - starve_before == 1 && (status >> 4 & 1), "%s: STARVE counted %u, IRQ_STATUS 0x%x",
           variant.name, starve_after - starve_before, status);
    env.apb_write(kRegIrqStatus, 1u << 4);

    expect(env, log.losses() == 2, "%s: %d losses before the starved grant", variant.name, log.losses());
    expect(env, starved_request == kReqOwn, "%s: starved request is %s", variant.name,
           starved_request < 0 ? "missing" : req_name(starved_request));
    if (starved_request >= 0 && log.answers.size() == 3 && log.grants.size() >= 3) {
      uint64_t grant = log.grants.back().cycle;
      bool paired = log.snoops[2] == grant + offset && log.grants.back().op == kReqOwn;
      starved_pairs += paired;
      expect(env, paired, "%s: starved GRANT at cycle %llu, snoop at cycle %llu", variant.name, ull(grant), ull(log.snoops[2]));
      expect(env, log.answers[2].op == kSrWbPend, "%s: snoop %d cycles after the starved grant answered %s", variant.name,
             offset, sr_name(log.answers[2].op));
    } else {
      expect(env, false, "%s: %zu answers, %zu grants (3 each expected)", variant.name, log.answers.size(), log.grants.size());
    }
    for (size_t k = 0; k + 1 < log.grants.size() && k < 2; k++) {
      expect(env, k < log.snoops.size() && log.snoops[k] == log.grants[k].cycle + 1,
             "%s: snoop %zu not in the cycle after grant %zu", variant.name, k, k);
    }
    if (log.posts.size() == 1) {
      const WdEvent& post = log.posts[0].event;
      expect(env, post.op == kWdWb && post.be == variant.strb, "%s: write %s with be %016llx (strobes %016llx)", variant.name,
             wd_name(post.op), ull(post.be), ull(variant.strb));
    } else {
      expect(env, false, "%s: line written %zu times", variant.name, log.posts.size());
    }
  }
  settle(env);
  bound.check();
  expect(env, starved_pairs > 0, "a snoop %d cycles after the starved grant was seen %d times", offset, starved_pairs);
  note(env, "a snoop %d cycles after the starved grant was seen %d times of 3, each after two losses", offset,
       starved_pairs);
}

TB_TEST(t_model_starved_commit, 300000) { starved_grant_snoop(env, 0, 0xF50000); }

// the snoop in the starved line's commit cycle, the cycle after its GRANT
TB_TEST(t_starve_snoop_next, 300000) { starved_grant_snoop(env, 1, 0xF58000); }

// upgrade OWN_D held at the request channel while the line is snooped, accepted before the INV
TB_TEST(t_model_upgrade_snoop, 200000) {
  start(env);
  HomeConfig& home = env.home.config();
  const uint64_t line = 0xF60000;
  Line agent_data;
  env.rng.fill(agent_data);
  LineLog log(env, line);

  bool granted = false;
  size_t req_hold = home.req_hold.size();
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line != line || event.op != kReqOwn || !log.grants.empty() || home.req_hold.size() > req_hold) return;
    home.req_hold.push_back({cycle + 1, 100000});
  });
  env.home.grant_hooks.push_back([&](uint64_t, uint64_t granted_line, int, int) { granted = granted || granted_line == line; });
  env.axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return granted; };

  // the snoop follows the first cycle the upgrade is shown
  uint64_t upgrade_shown = 0;
  uint64_t agent_done = 0;
  env.tickers.push_back([&](uint64_t cycle) {
    const Ports& pins = env.ports();
    if (upgrade_shown || !pins.o_hp_req_valid || pins.o_hp_req_op != kReqOwnD || pins.o_hp_req_addr != line) return;
    upgrade_shown = cycle - 1;
    env.agents.own_at(9, line, kUpperHalf, agent_data, cycle, [&](uint64_t done, const Line&, bool) { agent_done = done; });
  });
  env.home.snoop_hooks.push_back([&](uint64_t cycle, uint64_t snooped, int) {
    if (snooped != line || log.snoops.size() != 1 || req_hold >= home.req_hold.size()) return;
    // request ready returns once the answer is shown, and the answer waits two cycles more
    home.req_hold[req_hold].cycles = cycle + 4 - home.req_hold[req_hold].start;
    home.sr_hold.push_back({cycle + 3, 3});
  });

  WriteBurst burst = env.axi.make_lines(0, line, 1, 0, env.rng);
  burst.beats[0].strb = kLowerHalf;
  Line device = burst.beats[0].data;
  env.axi.write(std::move(burst));
  wait_b(env, 1, 50000);
  env.axi.w_gate = nullptr;
  settle(env);

  int crossed = 0;
  if (log.requests.size() == 2 && log.answers.size() >= 1 && log.grants.size() == 2 && !log.snoops.empty()) {
    const auto& upgrade = log.requests[1];
    const auto& answer = log.answers[0];
    expect(env, log.requests[0].op == kReqOwn && log.grants[0].op == kReqOwn && upgrade.op == kReqOwnD,
           "requests %s then %s", req_name(log.requests[0].op), req_name(upgrade.op));
    expect(env, upgrade_shown && upgrade_shown < log.snoops[0], "upgrade shown at cycle %llu, snoop at %llu",
           ull(upgrade_shown), ull(log.snoops[0]));
    expect(env, answer.op == kSrInv, "snoop during the upgrade answered %s", sr_name(answer.op));
    crossed = upgrade.cycle > log.snoops[0] && upgrade.cycle < answer.cycle;
    expect(env, crossed, "OWN_D accepted at cycle %llu, snoop at %llu, INV accepted at %llu", ull(upgrade.cycle),
           ull(log.snoops[0]), ull(answer.cycle));
    expect(env, log.grants[1].op == kReqOwnD && agent_done > answer.cycle && log.grants[1].cycle > agent_done,
           "GRANT_D at cycle %llu, agent's write at %llu, INV at %llu", ull(log.grants[1].cycle), ull(agent_done),
           ull(answer.cycle));
  } else {
    expect(env, false, "%zu requests, %zu snoops, %zu answers, %zu grants (2, 1, 1, 2 expected)", log.requests.size(),
           log.snoops.size(), log.answers.size(), log.grants.size());
  }
  if (log.posts.size() == 1) {
    const WdEvent& post = log.posts[0].event;
    expect(env, post.op == kWdWb && post.be == kFullMask && same_bytes(post.data, device, kLowerHalf) &&
                    same_bytes(post.data, agent_data, kUpperHalf),
           "write %s be %016llx data %s", wd_name(post.op), ull(post.be), hex_line(post.data).c_str());
  } else {
    expect(env, false, "line written %zu times", log.posts.size());
  }
  expect(env, same_bytes(env.home.memory(line), device, kLowerHalf) && same_bytes(env.home.memory(line), agent_data, kUpperHalf),
         "memory of line 0x%llx is %s", ull(line), hex_line(env.home.memory(line)).c_str());
  expect(env, crossed > 0, "an upgrade accepted between its snoop and the INV was seen %d times", crossed);
  note(env, "an upgrade accepted between its snoop and the INV was seen %d times; GRANT_D carried the agent's half", crossed);
}

}  // namespace tb
