#include <map>
#include <set>

#include "tb_streams.h"
#include "tb_tests.h"

namespace tb {

namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

}  // namespace

// DR1: several short writes in one line, bursts sharing a line in consecutive cycles, and
// predecessors released while their successors are looked up
TB_TEST(t_dr1, 600000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t base = 0xD00000;
  for (int round = 0; round < 40; round++) {
    uint64_t line = base + round;
    for (int k = 0; k < 3; k++) {
      axi.write(axi.make_write(1 + (round + k) % 3, addr_of(line) + 16 * k + env.rng.below(4) * 4, 0, 4, kBurstIncr, 0,
                               env.rng));
    }
    axi.write(axi.make_write(4, addr_of(line) + 48, 1, 4, kBurstIncr, 0, env.rng));
    axi.write(axi.make_lines(5, line, 1, 0, env.rng));
    axi.write(axi.make_write(4, addr_of(line) + 8, 0, 3, kBurstIncr, 0, env.rng));
    if (round % 8 == 7) env.drain(50000);
    if (round % 5 == 4) env.step(env.rng.range(60, 120));
  }
  settle(env);
  note(env, "%llu lines posted", static_cast<unsigned long long>(env.home.stats().writes));
}

// DR2 and SR2: snoops timed from the grant's cycle to past the commit of each line
static void snoop_near_commit(Env& env, bool data_first) {
  start(env);
  const uint64_t base = 0xD10000;
  std::map<uint64_t, int> delay;
  snoop_after_grant(env, delay);
  if (!data_first) env.home.config().grant_latency = 30;
  for (int k = 0; k < 64; k++) {
    uint64_t line = base + 4 * k;
    delay[line] = k % 8;
    WriteBurst burst = k % 4 == 3 ? env.axi.make_write(1 + k % 4, addr_of(line) + 32, 0, 5, kBurstIncr, 0, env.rng)
                                  : env.axi.make_lines(1 + k % 4, line, 1, 0, env.rng);
    if (!data_first) {
      // data arrives around the grant, so commits fall near the snoops
      env.axi.w_gate = [&env](uint64_t, const WriteBurst&, size_t) { return env.rng.percent(4); };
    }
    env.axi.write(std::move(burst));
    wait_b(env, k + 1);
  }
  env.axi.w_gate = nullptr;
  settle(env);
  const HomeStats& stats = env.home.stats();
  expect(env, stats.answers[kSrInv] + stats.answers[kSrInvData] > 0 && stats.answers[kSrWbPend] > 0,
         "no loss or no WB_PEND among the answers");
  note(env, "answers: %llu MISS, %llu INV, %llu INV_DATA, %llu WB_PEND",
       static_cast<unsigned long long>(stats.answers[kSrMiss]), static_cast<unsigned long long>(stats.answers[kSrInv]),
       static_cast<unsigned long long>(stats.answers[kSrInvData]),
       static_cast<unsigned long long>(stats.answers[kSrWbPend]));
}

TB_TEST(t_dr2, 600000) { snoop_near_commit(env, false); }

// DR3: re-requests only after the answer's handshake; a write accepted before its WB_PEND
TB_TEST(t_dr3, 600000) {
  start(env);
  const uint64_t base = 0xD20000;
  env.home.config().sr_ready_percent = 40;
  std::map<uint64_t, int> delay;
  snoop_after_grant(env, delay, 5);
  for (int k = 0; k < 48; k++) {
    uint64_t line = base + 2 * k;
    delay[line] = k % 3;
    if (k % 3 == 0) {
      // committed lines wait for the write channel while the snoop answers WB_PEND
      env.home.config().wd_hold.push_back({env.cycle() + 70, 40});
    }
    env.axi.write(env.axi.make_lines(2 + k % 5, line, 2, 0, env.rng));
  }
  settle(env, 300000);
  note(env, "%llu WB_PEND answers, %llu losses", static_cast<unsigned long long>(env.home.stats().answers[kSrWbPend]),
       static_cast<unsigned long long>(env.home.stats().answers[kSrInv] + env.home.stats().answers[kSrInvData]));
}

// DR4: a merged line loses, an agent writes other bytes, and the next grant must merge again
TB_TEST(t_dr4, 600000) {
  start(env);
  const uint64_t base = 0xD30000;
  std::set<uint64_t> once;
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int op) {
    if (op != kReqOwnD || once.count(line) || line < base || line >= base + 0x100) return;
    once.insert(line);
    Line data;
    env.rng.fill(data);
    env.agents.own_at(9, line, 0xff000000000000ffull, data, cycle + 6);
  });
  for (int k = 0; k < 32; k++) {
    uint64_t line = base + 2 * k;
    env.axi.write(env.axi.make_write(1 + k % 4, addr_of(line) + 16, 1, 4, kBurstIncr, 0, env.rng));
  }
  env.drain(100000);

  // a starved partial line under a hammering agent goes as WB with byte enables
  env.agents.hammer(6, base + 0x200, 0);
  env.axi.write(env.axi.make_write(7, addr_of(base + 0x200) + 8, 2, 3, kBurstIncr, 0, env.rng));
  env.axi.write(env.axi.make_lines(7, base + 0x201, 2, 0, env.rng));
  env.run_until([&] { return env.axi.idle(); }, 100000, "writes under the hammer");
  env.agents.stop_hammer();
  settle(env);
  note(env, "%llu GRANT_D, %llu losses", static_cast<unsigned long long>(env.home.stats().grants_d),
       static_cast<unsigned long long>(env.home.stats().answers[kSrInv] + env.home.stats().answers[kSrInvData]));
}

// DR5: a 100-byte packet in two full-width beats is merged and stashed
TB_TEST(t_dr5, 400000) {
  start(env);
  std::map<uint64_t, int> sent;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) { sent[event.line] = event.op; });
  const uint64_t base = 0xD40000;
  for (int k = 0; k < 16; k++) {
    uint64_t line = base + 4 * k;
    WriteBurst packet = env.axi.make_write(1 + k % 4, addr_of(line), 1, 6, kBurstIncr,
                                           1 << kAwuserStash | 3 << kAwuserCoreLsb, env.rng);
    packet.beats[1].strb = (1ull << 36) - 1;
    env.axi.write(std::move(packet));
  }
  settle(env);
  for (int k = 0; k < 16; k++) {
    uint64_t tail = base + 4 * k + 1;
    expect(env, sent.count(tail) && sent[tail] == kWdStash, "packet tail 0x%llx went as %s",
           static_cast<unsigned long long>(tail), sent.count(tail) ? wd_name(sent[tail]) : "nothing");
  }
}

// DR6: a read of a committed line that is not whole waits until the line posts
TB_TEST(t_dr6, 600000) {
  start(env);
  const uint64_t line = 0xD50000;
  uint64_t posted = 0;
  uint64_t read = 0;
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) {
    if (event.line == line) posted = cycle;
  });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce && event.line == line) read = cycle;
  });
  // starve the holed line so that it goes with byte enables only, then hold the write channel
  env.agents.hammer(6, line, 0);
  WriteBurst holed = env.axi.make_lines(3, line, 1, 0, env.rng);
  holed.beats[0].strb = 0x00ff00ff00ff00ffull;
  env.axi.write(std::move(holed));
  env.home.config().wd_hold.push_back({env.cycle() + 1, 1500});
  env.step(600);
  env.agents.stop_hammer();
  env.axi.read(read_of(3, addr_of(line), 0));
  settle(env);
  expect(env, posted && read > posted, "RD_ONCE at cycle %llu, the write posted at cycle %llu",
         static_cast<unsigned long long>(read), static_cast<unsigned long long>(posted));
}

// DR7: poisoned old data carries into the merged line and into INV_DATA
TB_TEST(t_dr7, 400000) {
  start(env);
  const uint64_t base = 0xD60000;
  for (int i = 0; i < 16; i++) env.home.set_poison(base + i, true);
  std::map<uint64_t, WdEvent> sent;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) { sent[event.line] = event; });
  std::map<uint64_t, int> delay;
  for (int i = 8; i < 16; i++) delay[base + i] = 0;
  snoop_after_grant(env, delay);
  for (int i = 0; i < 16; i++) {
    int user = i % 2 ? 1 << kAwuserStash | 2 << kAwuserCoreLsb : 0;
    env.axi.write(env.axi.make_write(1 + i % 4, addr_of(base + i) + 8, 1, 4, kBurstIncr, user, env.rng));
  }
  settle(env);
  for (int i = 0; i < 16; i++) {
    auto it = sent.find(base + i);
    bool ok = it != sent.end() && it->second.poison && it->second.op == kWdWb;
    expect(env, ok, "merged line 0x%llx over poisoned data went %s poison %d", static_cast<unsigned long long>(base + i),
           it == sent.end() ? "unsent" : wd_name(it->second.op), it == sent.end() ? 0 : it->second.poison);
  }
  expect(env, env.home.stats().answers[kSrInvData] > 0, "no INV_DATA answered");
}

// DR8: misses and hits back to back, each exactly 3 cycles after its snoop
TB_TEST(t_dr8, 400000) {
  start(env);
  env.home.config().spurious_snoop_percent = 30;
  env.axi.config().w_valid_percent = 30;
  RateConfig config;
  config.lines = 1500;
  config.snoop_percent = 15;
  config.ids = 8;
  RateTraffic traffic(env, config);
  env.run_until([&] { return traffic.generated_all() && env.axi.idle(); }, 300000, "snooped traffic");
  env.home.config().spurious_snoop_percent = 0;
  settle(env);
  const HomeStats& stats = env.home.stats();
  expect(env, stats.answers[kSrMiss] > 50 && stats.answers[kSrInv] > 10, "too few answers: %llu MISS, %llu INV",
         static_cast<unsigned long long>(stats.answers[kSrMiss]), static_cast<unsigned long long>(stats.answers[kSrInv]));
  note(env, "%llu snoops, worst MISS %d, INV %d, INV_DATA %d, WB_PEND %d cycles",
       static_cast<unsigned long long>(stats.snoops), stats.max_latency[kSrMiss], stats.max_latency[kSrInv],
       stats.max_latency[kSrInvData], stats.max_latency[kSrWbPend]);
}

// DR9: one chain alone keeps its rate, and relaxed lines commit when no head is ready
TB_TEST(t_dr9, 600000) {
  start(env);
  const uint64_t base = 0xD70000;
  for (int k = 0; k < 200; k++) env.axi.write(env.axi.make_lines(9, base + 16 * k, 16, 0, env.rng));
  env.run_until([&] { return env.axi.idle(); }, 200000, "one chain's lines");
  uint64_t lines = env.home.stats().writes;
  double rate = static_cast<double>(lines) /
                static_cast<double>(env.home.stats().last_post_cycle - env.axi.first_aw_cycle() + 1);
  expect(env, rate > 0.5, "one chain runs at %.3f lines/cycle, half a line or less", rate);
  for (int k = 0; k < 40; k++) {
    int user = k % 2 ? 1 << kAwuserRelaxed : 0;
    env.axi.write(env.axi.make_lines(10 + k % 3, base + 0x1000 + 8 * k, 8, user, env.rng));
  }
  settle(env);
  note(env, "one chain: %.3f lines/cycle over %llu lines", rate, static_cast<unsigned long long>(lines));
}

// DR10: write data within 4 cycles of the last beat, without stash
TB_TEST(t_dr10, 400000) { cut_through(env, false, false); }

// DR11: one-line writes at offset 32 touch two partial lines each
TB_TEST(t_dr11, 800000) {
  start(env);
  const uint64_t base = 0xD80000;
  const int packets = 3000;
  for (int k = 0; k < packets; k++) {
    env.axi.write(env.axi.make_write(k % 16, addr_of(base + 2 * k) + 32, 1, 5, kBurstIncr, 0, env.rng));
  }
  env.run_until([&] { return env.axi.idle(); }, 400000, "offset-32 writes");
  uint64_t lines = env.home.stats().writes;
  double rate = static_cast<double>(lines) /
                static_cast<double>(env.home.stats().last_post_cycle - env.axi.first_aw_cycle() + 1);
  settle(env);
  // each of these lines takes two writes of the one buffer write port (W and old data), so
  // the port allows half a line a cycle; trackers must not be the bound (DR11), so expect
  // at least 90 percent of that
  expect(env, rate >= 0.45, "partial lines at %.3f lines/cycle, below 0.45 (90%% of the write-port bound)", rate);
  note(env, "%.3f partial lines/cycle over %llu lines", rate, static_cast<unsigned long long>(lines));
}

// SR1: a successor's OWN accepted while the WB_PEND answer waits on the response channel
TB_TEST(t_sr1, 400000) {
  start(env);
  const uint64_t base = 0xD90000;
  std::set<uint64_t> first_grant;
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (line < base || line >= base + 64 || first_grant.count(line)) return;
    first_grant.insert(line);
    env.home.config().sr_hold.push_back({cycle + 4, 60});
    env.agents.read_at(5, line, cycle + 3);
  });
  for (int k = 0; k < 16; k++) {
    uint64_t line = base + 2 * k;
    env.home.config().wd_hold.push_back({env.cycle() + 1, 90});
    env.axi.write(env.axi.make_lines(1, line, 1, 0, env.rng));
    env.axi.write(env.axi.make_lines(2, line, 1, 0, env.rng));
    wait_b(env, 2 * (k + 1), 50000);
  }
  settle(env);
  note(env, "%llu WB_PEND answers", static_cast<unsigned long long>(env.home.stats().answers[kSrWbPend]));
}

TB_TEST(t_sr2, 600000) { snoop_near_commit(env, true); }

// SR3: merges and buffer reads for R make progress under continuous W traffic
TB_TEST(t_sr3, 800000) {
  start(env);
  RateConfig config;
  config.lines = 6000;
  RateTraffic traffic(env, config);
  const uint64_t base = 0xDA0000;
  uint64_t partial_start = 0;
  uint64_t partial_end = 0;
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) {
    if (event.line >= base && event.line < base + 64) partial_end = cycle;
  });
  env.step(300);
  partial_start = env.cycle();
  for (int k = 0; k < 32; k++) {
    env.axi.write(env.axi.make_write(60 + k % 3, addr_of(base + 2 * k) + 8, 2, 4, kBurstIncr, 0, env.rng));
    env.axi.write(env.axi.make_lines(63, base + 2 * k + 1, 1, 0, env.rng));
    env.axi.read(read_of(63, addr_of(base + 2 * k + 1), 0));
  }
  env.run_until([&] { return traffic.generated_all() && env.axi.idle(); }, 600000, "traffic with merges and reads");
  settle(env);
  note(env, "partial lines done %llu cycles after their first AW",
       static_cast<unsigned long long>(partial_end - partial_start));
}

// SR4: starved lines in several chains request in parallel
TB_TEST(t_sr4, 600000) {
  start(env);
  const uint64_t base = 0xDB0000;
  std::vector<int> ids;
  for (int c = 0; c < 8; c++) {
    ids.push_back(20 + c);
    env.agents.hammer(4 + c % 4, base + 64 * c, 0);
  }
  BoundCheck bound(env, ids);
  for (int round = 0; round < 3; round++) {
    for (int c = 0; c < 8; c++) env.axi.write(env.axi.make_lines(20 + c, base + 64 * c, 2, 0, env.rng));
  }
  env.run_until([&] { return env.axi.idle(); }, 200000, "starved chains");
  env.agents.stop_hammer();
  settle(env);
  bound.check();
}

// SR5: every covered line requests at once, so a packet's head cuts through and its holed tail is merged
TB_TEST(t_sr5, 400000) { cut_through(env, true, true); }

// SR6: a WB with byte enables and clear poison keeps the stored poison
TB_TEST(t_sr6, 400000) {
  start(env);
  const uint64_t line = 0xDC0000;
  env.home.set_poison(line, true);
  env.home.set_poison(line + 1, true);
  env.agents.hammer(6, line, 0);
  WriteBurst holed = env.axi.make_lines(4, line, 2, 0, env.rng);
  holed.beats[0].strb = 0x0000000000ffff00ull;
  env.axi.write(std::move(holed));
  bool be_only = false;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    if (event.line == line && event.be != kFullMask) be_only = true;
  });
  env.run_until([&] { return env.axi.idle(); }, 100000, "holed write under the hammer");
  env.agents.stop_hammer();
  env.axi.read(read_of(4, addr_of(line), 1));
  settle(env);
  expect(env, be_only, "the holed line was not written with byte enables only");
  expect(env, env.home.poisoned(line), "line 0x%llx lost its poison", static_cast<unsigned long long>(line));
  expect(env, !env.home.poisoned(line + 1), "full clean write left line 0x%llx poisoned",
         static_cast<unsigned long long>(line + 1));
}

// RC1: ready heads of ID 0 meet the starved commits of fifteen other IDs. Each of those lines
// loses twice to a snoop in the cycle after its grant, and ID 0's burst is written when the
// first starved request is seen, so its grants fall among the starved ones. Every line is held
// to the commit bound.
TB_TEST(t_rc1, 400000) {
  start(env);
  const uint64_t base = 0xD80000;
  const int chains = kNumChains - 1;
  const int agent = 5;
  std::map<uint64_t, int> losses;
  std::map<uint64_t, uint64_t> starved_grant;
  std::vector<uint64_t> head_grants;
  bool burst_sent = false;
  BoundCheck bound(env, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int op) {
    if (losses.count(line) && (op == kSrInv || op == kSrInvData)) losses[line]++;
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    auto it = losses.find(line);
    if (it == losses.end()) {
      if (line >= base + 0x100 && line < base + 0x110) head_grants.push_back(cycle);
      return;
    }
    if (it->second < 2) {
      env.agents.own_at(agent, line, 0, Line{}, cycle + 1);
    } else {
      starved_grant[line] = cycle;
    }
  });
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    auto it = losses.find(event.line);
    if (it == losses.end() || it->second < 2 || burst_sent) return;
    burst_sent = true;
    env.axi.write(env.axi.make_lines(0, base + 0x100, 16, 0, env.rng));
  });
  for (int c = 1; c <= chains; c++) {
    uint64_t line = base + 4 * c;
    losses[line] = 0;
    env.axi.write(env.axi.make_lines(c, line, 1, 0, env.rng));
  }
  env.run_until([&] { return burst_sent && env.axi.idle(); }, 200000, "the starved lines and ID 0's burst");
  settle(env);
  bound.check();
  int near = 0;
  for (auto& [line, cycle] : starved_grant) {
    for (uint64_t grant : head_grants) {
      if (cycle + 8 >= grant && cycle <= grant + 8) {
        near++;
        break;
      }
    }
  }
  expect(env, static_cast<int>(starved_grant.size()) == chains, "%zu of %d lines were granted starved",
         starved_grant.size(), chains);
  expect(env, near > 0, "no starved GRANT within 8 cycles of a GRANT of ID 0's burst");
  note(env, "%zu starved GRANTs, %d of them within 8 cycles of a GRANT of ID 0's burst", starved_grant.size(), near);
}

// RC2: a relaxed line between two strict lines of one ID is granted around its elder's GRANT
// (the home's latency is raised for the elder's request), so it commits on the relaxed path in
// the cycles just before the elder commits and then follows it as the head. The RTL's
// assertion that a strict pick fails only under a snoop block checks the head-ready flag of
// that line.
TB_TEST(t_rc2, 400000) {
  start(env);
  const uint64_t base = 0xD90000;
  HomeConfig& home = env.home.config();
  const int latency = home.grant_latency;
  const int offsets = 9;
  const int rounds = 3;
  uint64_t elder = 0;
  int offset = 0;
  uint64_t relaxed_first = 0;
  std::map<uint64_t, uint64_t> grant_cycle;
  std::map<uint64_t, uint64_t> post_cycle;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce) return;
    if (event.line == elder) home.grant_latency = latency + offset;
    if (event.line == elder + 1) home.grant_latency = latency;
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) { grant_cycle[line] = cycle; });
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) { post_cycle[event.line] = cycle; });
  int round = 0;
  int spread[2 * offsets + 1] = {};
  for (int r = 0; r < rounds; r++) {
    for (offset = 0; offset < offsets; offset++) {
      uint64_t line = base + 8 * round;
      elder = line;
      env.axi.write(env.axi.make_lines(1, line, 1, 0, env.rng));
      env.axi.write(env.axi.make_lines(1, line + 1, 1, 1 << kAwuserRelaxed, env.rng));
      env.axi.write(env.axi.make_lines(1, line + 2, 1, 0, env.rng));
      round++;
      wait_b(env, 3 * round);
      env.drain(20000);
      home.grant_latency = latency;
      int64_t gap = static_cast<int64_t>(grant_cycle[line]) - static_cast<int64_t>(grant_cycle[line + 1]);
      if (gap >= -offsets && gap <= offsets) spread[gap + offsets]++;
      relaxed_first += post_cycle[line + 1] < post_cycle[line];
      expect(env, post_cycle[line] < post_cycle[line + 2] && post_cycle[line + 1] < post_cycle[line + 2],
             "line 0x%llx: the strict line after the relaxed one posted first", ull(line + 2));
    }
  }
  settle(env);
  char text[512];
  int used = 0;
  for (int k = 0; k <= 2 * offsets; k++) {
    if (spread[k]) used += snprintf(text + used, sizeof(text) - used, " %+d:%d", k - offsets, spread[k]);
  }
  text[used] = 0;
  expect(env, relaxed_first > 0, "the relaxed line never posted ahead of its elder");
  note(env, "%d rounds, the relaxed line posted ahead of its elder in %llu; elder's GRANT after the relaxed one's, "
       "cycles:rounds%s", round, ull(relaxed_first), text);
}

}  // namespace tb
