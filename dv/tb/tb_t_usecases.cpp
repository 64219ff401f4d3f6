#include <algorithm>
#include <map>
#include <set>

#include "tb_streams.h"
#include "tb_tests.h"

namespace tb {

namespace {

double rate_of(Env& env, uint64_t lines) {
  uint64_t first = env.axi.first_aw_cycle();
  uint64_t last = env.home.stats().last_post_cycle;
  if (last <= first) return 0;
  return static_cast<double>(lines) / static_cast<double>(last - first + 1);
}

double measure_rate(Env& env, uint64_t lines, double snoop_percent, int latency) {
  env.home.config().grant_latency = latency;
  env.home.config().read_latency = latency;
  start(env);
  RateConfig config;
  config.lines = lines;
  config.snoop_percent = snoop_percent;
  RateTraffic traffic(env, config);
  env.run_until([&] { return traffic.generated_all() && env.axi.idle(); }, lines * 20 + 20000, "all lines written");
  double rate = rate_of(env, env.home.stats().writes);
  settle(env);
  return rate;
}

}  // namespace

// use case 1: payload then descriptor on 16 IDs, four polling agents, snoops and resets
TB_TEST(t_desc_order, 4000000) {
  start(env);
  StreamConfig config;
  config.batches = env.options().full ? 6000 : 700;
  Streams streams(env, config);
  env.agents.background(0.5, 0x5000000, 256);
  env.axi.config().b_ready_percent = 85;
  env.axi.config().w_valid_percent = 95;
  env.home.config().wd_ready_percent = 95;

  for (int round = 1; round <= 2; round++) {
    env.run_until([&] { return streams.batches() >= config.batches * round / 3; }, 2000000, "stream batches");
    env.step(env.rng.range(0, 60));
    env.reset(env.rng.range(1, 4));
  }
  env.run_until([&] { return streams.done(); }, 3000000, "every stream batch written and checked");
  settle(env);

  expect(env, streams.descriptors_seen() > config.batches, "agents saw only %llu descriptors",
         static_cast<unsigned long long>(streams.descriptors_seen()));
  expect(env, streams.lines_checked() > 0, "no earlier line was checked");
  note(env, "%llu batches, %llu lines, %llu descriptors seen, %llu earlier lines checked, %llu snoops, 2 resets%s",
       static_cast<unsigned long long>(streams.batches()), static_cast<unsigned long long>(streams.lines()),
       static_cast<unsigned long long>(streams.descriptors_seen()),
       static_cast<unsigned long long>(streams.lines_checked()),
       static_cast<unsigned long long>(env.home.stats().snoops), env.options().full ? "" : " (CI size)");
}

// use case 2: aligned 4 to 16 line bursts on 16 IDs against an 80-cycle home
static void line_rate(Env& env, double snoop_percent, double target) {
  uint64_t lines = env.options().full ? 100000 : 20000;
  if (env.options().sweep) {
    RunOptions options = env.options();
    options.sweep = false;
    for (int latency : {20, 40, 80, 120, 160}) {
      Env sweep(options);
      sweep.watchdog_limit = lines * 40 + 100000;
      double rate = measure_rate(sweep, lines, snoop_percent, latency);
      note(env, "L=%d: %.3f lines/cycle", latency, rate);
      for (int i = 0; i < sweep.log.errors() && i < 1; i++) env.log.error(env.cycle(), "sweep", "%s", sweep.log.first().c_str());
    }
    return;
  }
  double rate = measure_rate(env, lines, snoop_percent, 80);
  note(env, "%.3f lines/cycle over %llu lines with %.0f%% snooped (%llu snoops), target %.2f, %s", rate,
       static_cast<unsigned long long>(lines), snoop_percent, static_cast<unsigned long long>(env.home.stats().snoops),
       target, env.options().full ? "requirement size" : "CI size, make full runs 100,000 lines");
  expect(env, rate >= target, "line rate %.3f below %.2f", rate, target);
}

TB_TEST(t_line_rate, 6000000) { line_rate(env, 0, 0.93); }

TB_TEST(t_line_rate_snoop, 6000000) { line_rate(env, 5, 0.80); }

// a head line whose ownership is held commits on its last beat: write data within 4 cycles
void cut_through(Env& env, bool stash, bool packets) {
  start(env);
  const int core = 5;
  CutCheck cut(env);
  std::set<uint64_t> granted;
  std::set<uint64_t> posted;
  std::set<uint64_t> must_stash;
  std::map<uint64_t, uint64_t> requested;

  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (!requested.count(event.line)) requested[event.line] = cycle;
  });
  env.home.grant_hooks.push_back([&](uint64_t, uint64_t line, int, int) { granted.insert(line); });
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) {
    granted.erase(event.line);
    posted.insert(event.line);
    if (stash && must_stash.count(event.line) && (event.op != kWdStash || event.core != core)) {
      env.log.error(cycle, "test", "line 0x%llx went as %s to core %d, expected WR_STASH to core %d",
                    static_cast<unsigned long long>(event.line), wd_name(event.op), event.core, core);
    }
  });

  // a beat goes out once its burst's lines are granted and the line before it has posted
  env.axi.w_gate = [&](uint64_t, const WriteBurst& burst, size_t beat) {
    auto lanes = beat_lanes(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst);
    for (const auto& each : lanes) {
      if (!granted.count(each.line) && !posted.count(each.line)) return false;
    }
    uint64_t line = lanes[beat].line;
    return line == lanes[0].line || posted.count(line - 1);
  };
  env.axi.w_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst, size_t beat) {
    auto lanes = beat_lanes(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst);
    uint64_t line = lanes[beat].line;
    bool last_of_line = beat + 1 == lanes.size() || lanes[beat + 1].line != line;
    if (last_of_line && requested.count(line) && requested[line] > cycle) {
      env.log.error(cycle, "test", "line 0x%llx requested only after its last beat",
                    static_cast<unsigned long long>(line));
    }
  });

  const uint64_t base = 0x600000;
  int full_lines = 0;
  int user = stash ? 1 << kAwuserStash | core << kAwuserCoreLsb : 0;
  for (int k = 0; k < 8; k++) {
    int id = 9 + k;
    uint64_t line = base + 16 * k;
    WriteBurst burst;
    int lines;
    if (packets) {
      // a 100-byte packet: the tail line is covered by address and has strobe holes
      burst = env.axi.make_write(id, addr_of(line), 1, 6, kBurstIncr, user, env.rng);
      burst.beats[1].strb = (1ull << (100 - 64)) - 1;
      lines = 2;
      full_lines += 1;
      must_stash.insert(line);
      must_stash.insert(line + 1);
    } else if (k % 2) {
      burst = env.axi.make_write(id, addr_of(line), 3, 5, kBurstIncr, user, env.rng);
      lines = 2;
      full_lines += 2;
    } else {
      burst = env.axi.make_lines(id, line, 4, user, env.rng);
      lines = 4;
      full_lines += 4;
    }
    if (!packets) {
      for (int i = 0; i < lines; i++) must_stash.insert(line + i);
    }
    env.axi.write(std::move(burst));
    wait_b(env, k + 1);
    for (int i = 0; stash && i < lines; i++) {
      Line cached;
      bool held = env.home.core_holds(core, line + i, &cached);
      expect(env, held, "core %d does not hold stashed line 0x%llx", core, static_cast<unsigned long long>(line + i));
      expect(env, !held || cached == env.home.memory(line + i), "core %d holds other data than memory for 0x%llx",
             core, static_cast<unsigned long long>(line + i));
    }
  }
  env.axi.w_gate = nullptr;
  settle(env);
  cut.finish();
  expect(env, cut.qualified() == static_cast<uint64_t>(full_lines),
         "%llu of %d whole lines met the cut-through conditions at the ports",
         static_cast<unsigned long long>(cut.qualified()), full_lines);
  for (const auto& result : cut.results()) {
    if (!result.qualified) {
      note(env, "line 0x%llx, last beat in cycle %llu: %s", static_cast<unsigned long long>(result.line),
           static_cast<unsigned long long>(result.beat), result.missed.c_str());
    }
  }
  note(env, "%llu lines cut through, %llu written within 4 cycles of their last beat",
       static_cast<unsigned long long>(cut.qualified()), static_cast<unsigned long long>(cut.in_time()));
}

TB_TEST(t_stash_cut, 400000) { cut_through(env, true, false); }

// use case 4: snoop answers while requests are held off, and the commit bound under a hammering agent
TB_TEST(t_snoop_wait, 2000000) {
  start(env);
  HomeConfig& home = env.home.config();

  // phase 1: the request channel held off for 1,000 cycles
  home.spurious_snoop_percent = 3;
  uint64_t hold_start = env.cycle() + 400;
  uint64_t hold_end = hold_start + 1000;
  home.req_hold.push_back({hold_start, 1000});
  uint64_t hits = 0;
  uint64_t misses = 0;
  env.home.answer_hooks.push_back([&](uint64_t cycle, uint64_t, int op) {
    if (cycle < hold_start || cycle > hold_end) return;
    if (op == kSrMiss) {
      misses++;
    } else {
      hits++;
    }
  });
  std::vector<uint64_t> recent;
  env.axi.aw_hooks.push_back([&](uint64_t, const WriteBurst& burst) {
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) recent.push_back(line);
  });
  env.tickers.push_back([&](uint64_t cycle) {
    if (cycle < hold_start || cycle > hold_end || cycle % 16) return;
    for (int tries = 0; tries < 8 && !recent.empty(); tries++) {
      uint64_t line = recent[env.rng.below(recent.size())];
      if (env.home.bridge_owns(line)) {
        env.agents.read_at(5, line, cycle);
        break;
      }
    }
  });
  env.axi.config().w_valid_percent = 25;
  RateConfig first;
  first.lines = 3000;
  first.ids = 8;
  first.snoop_percent = 5;
  RateTraffic first_traffic(env, first);
  env.run_until([&] { return first_traffic.generated_all() && env.axi.idle() && env.cycle() > hold_end; }, 400000,
                "phase 1 traffic");
  env.drain(100000);
  first_traffic.stop_snoops();
  hold_start = hold_end = ~0ull;
  const HomeStats& stats = env.home.stats();
  expect(env, hits > 0 && misses > 0, "during the hold-off %llu hits and %llu misses were answered",
         static_cast<unsigned long long>(hits), static_cast<unsigned long long>(misses));
  note(env, "hold-off: %llu hits, %llu misses answered; worst MISS %d, INV %d, INV_DATA %d, WB_PEND %d cycles",
       static_cast<unsigned long long>(hits), static_cast<unsigned long long>(misses), stats.max_latency[kSrMiss],
       stats.max_latency[kSrInv], stats.max_latency[kSrInvData], stats.max_latency[kSrWbPend]);
  home.spurious_snoop_percent = 0;
  env.axi.config().w_valid_percent = 100;

  // phase 2: agent 6 takes line H whenever the bridge holds it
  const uint64_t hammered = 0x7000001;
  BoundCheck bound(env, {7});
  env.agents.hammer(6, hammered, 0);
  RateConfig background;
  background.lines = 2000;
  background.ids = 6;
  background.backlog = 2;
  background.base_line = 0x48000000;
  RateTraffic traffic(env, background);
  for (int k = 0; k < 24; k++) env.axi.write(env.axi.make_lines(7, hammered - 1, 4, 0, env.rng));
  env.run_until([&] { return traffic.generated_all() && env.axi.idle(); }, 600000, "hammered writes");
  env.agents.stop_hammer();
  settle(env);
  bound.check();
  note(env, "hammer took the line %llu times", static_cast<unsigned long long>(env.agents.hammer_count()));
}

// use case 5: unaligned, holed and poisoned lines, checked byte for byte at the end
TB_TEST(t_partial_poison, 600000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0x900000;

  // old data poisoned at the home for GRANT_D and RD_DATA
  for (int i = 0; i < 4; i++) env.home.set_poison(base + 0x100 + i, true);
  env.home.set_poison(base + 0x200, true);

  // agents change bytes first, so merges must use the current value
  Line agent_data;
  rng.fill(agent_data);
  for (int i = 0; i < 8; i++) env.agents.own_at(9, base + i, 0x00ff00ff00ff00ffull, agent_data, env.cycle());
  env.step(200);

  // other agents read a tenth of the lines while they are written
  env.axi.aw_hooks.push_back([&env](uint64_t cycle, const WriteBurst& burst) {
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) {
      if (env.rng.percent(10)) env.agents.read_at(5, line, cycle + env.rng.range(0, 120));
    }
  });

  // unaligned first and last lines
  axi.write(axi.make_write(1, addr_of(base) + 24, 3, 6, kBurstIncr, 0, rng));
  axi.write(axi.make_write(2, addr_of(base + 5) + 40, 20, 3, kBurstIncr, 0, rng));
  axi.write(axi.make_write(3, addr_of(base + 8) + 3, 40, 2, kBurstIncr, 1 << kAwuserStash | 2 << kAwuserCoreLsb, rng));
  // strobe holes in covered lines
  axi.write(axi.make_write(4, addr_of(base + 0x20), 7, 6, kBurstIncr, 0, rng, 10));
  axi.write(axi.make_write(5, addr_of(base + 0x30), 3, 6, kBurstIncr, 1 << kAwuserStash | 3 << kAwuserCoreLsb, rng, 3));
  // one poisoned beat: its line only, B SLVERR
  WriteBurst poisoned = axi.make_lines(6, base + 0x40, 3, 0, rng);
  poisoned.beats[1].poison = true;
  axi.write(std::move(poisoned));
  WriteBurst narrow = axi.make_write(7, addr_of(base + 0x48), 15, 5, kBurstIncr, 0, rng);
  narrow.beats[3].poison = true;
  axi.write(std::move(narrow));
  // merges with poisoned old data, one of them stashed
  axi.write(axi.make_write(8, addr_of(base + 0x100) + 8, 2, 6, kBurstIncr, 0, rng));
  axi.write(axi.make_write(9, addr_of(base + 0x102) + 16, 0, 4, kBurstIncr, 1 << kAwuserStash | 4 << kAwuserCoreLsb, rng));
  // full-line write with clear poison over a poisoned line
  axi.write(axi.make_lines(10, base + 0x103, 1, 0, rng));
  // wrap and fixed partial lines
  axi.write(axi.make_write(11, addr_of(base + 0x50) + 48, 7, 3, kBurstWrap, 0, rng));
  axi.write(axi.make_write(12, addr_of(base + 0x51) + 20, 5, 2, kBurstFixed, 0, rng));
  // random partial bursts, some poisoned
  for (int k = 0; k < 40; k++) {
    int size = rng.range(0, 6);
    int len = rng.range(0, 12);
    uint64_t addr = addr_of(base + 0x60 + rng.below(32)) + rng.below(64);
    axi.write(axi.make_write(13 + k % 20, addr, len, size, kBurstIncr, 0, rng, 5, 3));
  }
  wait_b(env, 12 + 40, 400000);

  // reads of poisoned lines: RD_DATA poison gives SLVERR
  axi.read(read_of(30, addr_of(base + 0x200), 0));
  axi.read(read_of(31, addr_of(base + 0x100), 3));
  axi.read(read_of(6, addr_of(base + 0x40), 2));
  settle(env);

  for (int i = 0; i < 3; i++) {
    bool expected = i == 1;
    expect(env, env.home.poisoned(base + 0x40 + i) == expected, "line 0x%llx poison %d, expected %d",
           static_cast<unsigned long long>(base + 0x40 + i), env.home.poisoned(base + 0x40 + i), expected);
  }
  expect(env, !env.home.poisoned(base + 0x103), "full clean write left line 0x%llx poisoned",
         static_cast<unsigned long long>(base + 0x103));
  note(env, "%llu lines posted, %llu as WR_STASH", static_cast<unsigned long long>(env.home.stats().writes),
       static_cast<unsigned long long>(env.home.stats().stashes));
}

// reads: RD_ONCE, same-ID waits, buffer hits, the partial committed line, order, narrow bursts, slot cap
TB_TEST(t_reads, 800000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0xA00000;
  int reads_at_home = 0;
  int most_reads = 0;
  std::set<int> open_reads;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op != kReqRdOnce) return;
    reads_at_home++;
    open_reads.insert(event.tag);
    most_reads = std::max(most_reads, static_cast<int>(open_reads.size()));
  });
  env.home.read_data_hooks.push_back([&](uint64_t, uint64_t, int tag) { open_reads.erase(tag); });
  uint64_t partial_line = base + 0xC0;
  uint64_t partial_posted = 0;
  uint64_t partial_read = 0;
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) {
    if (event.line == partial_line) partial_posted = cycle;
  });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce && event.line == partial_line) partial_read = cycle;
  });

  // plain RD_ONCE lines
  for (int i = 0; i < 8; i++) axi.read(read_of(i, addr_of(base + 4 * i), 3));
  env.drain(50000);

  // a read behind a same-ID write to the same lines
  axi.write(axi.make_lines(20, base + 0x40, 4, 0, rng));
  axi.read(read_of(20, addr_of(base + 0x40), 3));
  axi.write(axi.make_write(21, addr_of(base + 0x48) + 8, 1, 4, kBurstIncr, 0, rng));
  axi.read(read_of(21, addr_of(base + 0x48), 0));
  env.drain(50000);

  // committed lines held while write data is held off: served from the buffer
  int before_home = reads_at_home;
  env.home.config().wd_hold.push_back({env.cycle() + 1, 600});
  axi.write(axi.make_lines(22, base + 0x80, 4, 0, rng));
  axi.read(read_of(22, addr_of(base + 0x80), 3));
  env.drain(50000);
  expect(env, reads_at_home == before_home, "%d RD_ONCE for lines committed and held in the buffer",
         reads_at_home - before_home);

  // partial committed line: the read waits for it to post, then reads the home
  env.home.config().wd_hold.push_back({env.cycle() + 250, 1200});
  env.agents.hammer(7, partial_line, 0);
  WriteBurst holed = axi.make_lines(23, partial_line, 1, 0, rng);
  holed.beats[0].strb = 0x0000ffff0000ffffull;
  axi.write(std::move(holed));
  env.step(400);
  env.agents.stop_hammer();
  axi.read(read_of(23, addr_of(partial_line), 0));
  env.drain(80000);
  expect(env, partial_posted && partial_read > partial_posted,
         "RD_ONCE of the partial line at cycle %llu, its write posted at cycle %llu",
         static_cast<unsigned long long>(partial_read), static_cast<unsigned long long>(partial_posted));

  // R order across IDs, narrow, wrap and fixed reads
  for (int k = 0; k < 24; k++) {
    int size = rng.range(0, 6);
    int burst = k % 3 == 0 ? kBurstIncr : (k % 3 == 1 ? kBurstWrap : kBurstFixed);
    int len = burst == kBurstWrap ? (1 << rng.range(1, 4)) - 1 : rng.range(0, 15);
    uint64_t addr = addr_of(base + 0x100 + rng.below(64));
    addr = burst == kBurstWrap ? addr & ~((1ull << size) - 1) : addr + rng.below(64);
    axi.read(read_of(rng.range(0, 63), addr, len, size, burst));
  }
  env.drain(100000);

  // more than 16 lines in flight against a slow home
  env.home.config().read_latency = 300;
  axi.read(read_of(40, addr_of(base + 0x200), 39));
  axi.read(read_of(41, addr_of(base + 0x300), 15));
  settle(env);
  expect(env, most_reads == kNumReadEntries, "at most %d RD_ONCE open at once, expected the cap of %d", most_reads,
         kNumReadEntries);
  note(env, "%d RD_ONCE, at most %d open", reads_at_home, most_reads);
}

}  // namespace tb
