#include <set>

#include "tb_streams.h"
#include "tb_tests.h"

namespace tb {

// a snoop in the cycle of the grant for a head write
TB_TEST(t_corner_snoop_grant, 400000) {
  start(env);
  std::set<uint64_t> targets;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce || !targets.count(event.line)) return;
    targets.erase(event.line);
    env.agents.read_at(4, event.line, cycle);
  });
  const uint64_t base = 0xB00000;
  for (int k = 0; k < 24; k++) {
    uint64_t line = base + 8 * k;
    targets.insert(line);
    int id = 1 + k % 6;
    if (k % 3 == 2) {
      env.axi.write(env.axi.make_write(id, addr_of(line) + 16, 1, 5, kBurstIncr, 0, env.rng));
    } else {
      env.axi.write(env.axi.make_lines(id, line, 1 + k % 3, 0, env.rng));
    }
    wait_b(env, k + 1);
  }
  settle(env);
  expect(env, env.home.stats().same_cycle_snoops >= 12, "only %llu snoops in the cycle of their grant",
         static_cast<unsigned long long>(env.home.stats().same_cycle_snoops));
  note(env, "%llu snoops in their grant's cycle", static_cast<unsigned long long>(env.home.stats().same_cycle_snoops));
}

// two chains write the same lines
TB_TEST(t_corner_two_chains, 600000) {
  start(env);
  const uint64_t base = 0xB10000;
  env.axi.config().w_valid_percent = 70;
  for (int k = 0; k < 120; k++) {
    int id = k % 2 ? 12 : 13;
    uint64_t line = base + env.rng.below(6);
    if (env.rng.percent(40)) {
      env.axi.write(env.axi.make_lines(id, line, env.rng.range(1, 3), 0, env.rng));
    } else {
      int size = env.rng.range(0, 5);
      env.axi.write(env.axi.make_write(id, addr_of(line) + env.rng.below(64), env.rng.range(0, 7), size, kBurstIncr,
                                       0, env.rng, 5));
    }
  }
  settle(env, 400000);
  note(env, "%llu lines posted", static_cast<unsigned long long>(env.home.stats().writes));
}

// INCR bursts across 4 KiB with partial lines at both ends
TB_TEST(t_corner_4k, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t page = 0x12300000;
  axi.write(axi.make_write(1, page - 40, 2, 6, kBurstIncr, 0, env.rng));
  axi.write(axi.make_write(2, page * 2 - 24, 11, 3, kBurstIncr, 0, env.rng));
  axi.write(axi.make_write(3, page * 3 - 70, 40, 2, kBurstIncr, 1 << kAwuserStash, env.rng));
  axi.write(axi.make_write(4, page * 4 - 64 * 3 - 8, 200, 0, kBurstIncr, 0, env.rng));
  axi.write(axi.make_write(5, page * 5 - 64 * 7 - 33, 15, 6, kBurstIncr, 0, env.rng));
  for (int k = 0; k < 30; k++) {
    int size = env.rng.range(0, 6);
    int len = env.rng.range(1, 255);
    uint64_t span = static_cast<uint64_t>(len + 1) << size;
    uint64_t addr = page * (6 + k) - env.rng.below(std::min<uint64_t>(span, 4096)) - 1;
    axi.write(axi.make_write(6 + k % 20, addr, len, size, kBurstIncr, 0, env.rng, 3));
  }
  axi.read(read_of(1, page - 40, 2));
  axi.read(read_of(2, page * 2 - 24, 11, 3));
  settle(env, 300000);
  note(env, "%llu lines posted", static_cast<unsigned long long>(env.home.stats().writes));
}

// every tracker busy while the chain's head is starved
TB_TEST(t_corner_starve_full, 600000) {
  start(env);
  const uint64_t hammered = 0xB20000;
  BoundCheck bound(env, {1});
  std::set<int> busy;
  size_t most = 0;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce) return;
    busy.insert(event.tag);
    most = std::max(most, busy.size());
  });
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) { busy.erase(event.tag); });
  env.agents.hammer(6, hammered, 0);
  env.axi.write(env.axi.make_lines(1, hammered, 1, 0, env.rng));
  for (int k = 0; k < 10; k++) env.axi.write(env.axi.make_lines(1, 0xB30000 + 16 * k, 16, 0, env.rng));
  for (int k = 0; k < 8; k++) env.axi.write(env.axi.make_lines(2 + k, 0xB38000 + 16 * k, 16, 0, env.rng));
  env.run_until([&] { return env.axi.idle(); }, 200000, "writes behind a starved head");
  env.agents.stop_hammer();
  settle(env);
  bound.check();
  expect(env, most >= static_cast<size_t>(kNumTrackers - 8), "at most %zu trackers were seen busy", most);
  note(env, "up to %zu trackers busy, hammer took the line %llu times", most,
       static_cast<unsigned long long>(env.agents.hammer_count()));
}

// reset while the bridge holds lines, then traffic from the first cycle after it
TB_TEST(t_corner_reset_owned, 600000) {
  start(env);
  env.axi.config().w_valid_percent = 15;
  RateConfig config;
  config.lines = 3000;
  config.ids = 8;
  RateTraffic traffic(env, config);
  std::vector<uint64_t> recent;
  env.axi.aw_hooks.push_back([&](uint64_t, const WriteBurst& burst) {
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) recent.push_back(line);
  });
  env.reset_hooks.push_back([&](uint64_t) { env.axi.clear_queued(); });

  for (int round = 0; round < 3; round++) {
    env.step(400 + env.rng.below(200));
    std::vector<uint64_t> held;
    for (uint64_t line : recent) {
      if (env.home.bridge_owns(line)) held.push_back(line);
    }
    expect(env, !held.empty(), "the bridge held no line when reset was asserted");
    env.assert_reset(env.rng.range(1, 3));
    env.step(1);
    env.home.snoop_spurious(0xB40000 + round);
    for (int i = 0; i < 4 && i < static_cast<int>(held.size()); i++) {
      env.agents.own_at(7, held[i], 0xff, Line{}, env.cycle());
    }
    env.axi.read(read_of(60, addr_of(0xB40000), 0));
    ApbOp id_read;
    id_read.addr = kRegId;
    id_read.done = [&env](uint64_t, uint32_t data, bool slverr) {
      expect(env, data == kIdValue && !slverr, "ID read 0x%08x slverr %d in the first cycles after reset", data, slverr);
    };
    env.apb.push(std::move(id_read));
    env.run_until([&] { return !env.in_reset(); }, 100, "end of reset");
    for (uint64_t line : held) {
      expect(env, !env.home.bridge_owns(line), "line 0x%llx still held after reset", static_cast<unsigned long long>(line));
    }
  }
  env.axi.config().w_valid_percent = 100;
  env.run_until([&] { return traffic.generated_all() && env.axi.idle(); }, 300000, "traffic after resets");
  settle(env);
  note(env, "3 resets with lines held, %llu lines posted", static_cast<unsigned long long>(env.home.stats().writes));
}

}  // namespace tb

namespace tb {

// random bursts of every type, size, alignment and length, with reads, snoops and backpressure
TB_TEST(t_random, 2000000) {
  start(env);
  Rng& rng = env.rng;
  AxiMaster& axi = env.axi;
  axi.config().w_valid_percent = 80;
  axi.config().aw_valid_percent = 70;
  axi.config().b_ready_percent = 60;
  axi.config().r_ready_percent = 60;
  axi.config().w_early = true;
  env.home.config().wd_ready_percent = 80;
  env.home.config().req_ready_percent = 85;
  env.home.config().sr_ready_percent = 90;
  env.home.config().spurious_snoop_percent = 1;
  env.agents.background(1, 0xE80000, 64);
  env.axi.aw_hooks.push_back([&env](uint64_t cycle, const WriteBurst& burst) {
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) {
      if (env.rng.percent(4)) env.agents.read_at(4 + env.rng.range(0, 3), line, cycle + env.rng.range(0, 150));
    }
  });
  env.apb_write(kRegWinBase + 4 * 0, static_cast<uint32_t>(addr_of(0xE00040)));
  env.apb_write(kRegWinBase + 4 * 2, static_cast<uint32_t>(addr_of(0xE0007f)));
  env.apb_write(kRegWinBase + 4 * 4, 1 | 9 << 8);

  const uint64_t base = 0xE00000;
  int bursts = env.options().full ? 3000 : 600;
  for (int k = 0; k < bursts; k++) {
    int id = rng.range(0, 63);
    int kind = rng.range(0, 9);
    int size = rng.range(0, 6);
    int burst = kind < 6 ? kBurstIncr : (kind < 8 ? kBurstWrap : kBurstFixed);
    int len = burst == kBurstWrap ? (1 << rng.range(1, 4)) - 1
                                  : (burst == kBurstFixed ? rng.range(0, 15) : (rng.percent(10) ? rng.range(16, 255) : rng.range(0, 15)));
    uint64_t addr = addr_of(base + rng.below(256)) + rng.below(64);
    if (rng.percent(5)) addr = (addr | 0xfff) - rng.below(96);
    if (burst == kBurstWrap) addr &= ~((1ull << size) - 1);
    int user = static_cast<int>(rng.below(256));
    if (rng.percent(50)) {
      axi.read(ArEvent{id, addr, len, size, burst, rng.percent(5)});
    } else {
      WriteBurst write = axi.make_write(id, addr, len, size, burst, user, rng, rng.percent(20) ? 15 : 0, 1);
      write.aw.lock = rng.percent(5);
      axi.write(std::move(write));
    }
    if (k % 50 == 49) env.run_until([&] { return axi.queued_writes() + axi.queued_reads() < 8; }, 200000, "queue room");
  }
  settle(env, 600000);
  note(env, "%d bursts, %llu lines posted, %llu R beats, %llu snoops", bursts,
       static_cast<unsigned long long>(env.home.stats().writes), static_cast<unsigned long long>(axi.r_beats()),
       static_cast<unsigned long long>(env.home.stats().snoops));
}

}  // namespace tb
