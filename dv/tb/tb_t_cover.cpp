#include <map>
#include <set>

#include "tb_tests.h"

namespace tb {

// a clean line, a line snooped once after its grant and a hammered line on each of 16 IDs,
// all outstanding together so that every chain takes commits with 0, 1 and 2 losses
TB_TEST(t_cover_chains, 800000) {
  start(env);
  const uint64_t base = 0xE00000;
  const int chains = 16;
  const uint64_t open = env.cycle() + 1500;
  auto clean = [&](int c) { return base + 64 * c; };
  auto snooped = [&](int c) { return base + 64 * c + 1; };
  auto hammered = [&](int c) { return base + 64 * c + 2; };

  // W waits, so each line holds ownership without data while it is snooped
  env.axi.w_gate = [&](uint64_t cycle, const WriteBurst&, size_t) { return cycle >= open; };
  std::set<uint64_t> first_request;
  for (int c = 0; c < chains; c++) first_request.insert(snooped(c));
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce || !first_request.count(event.line)) return;
    first_request.erase(event.line);
    env.agents.read_at(4 + event.line % 4, event.line, cycle + env.home.config().grant_latency + 10);
  });
  for (int c = 0; c < chains; c++) env.agents.hammer(4 + c % 4, hammered(c), 0);

  std::set<uint64_t> waiting;
  for (int c = 0; c < chains; c++) {
    int id = 40 + c;
    env.axi.write(env.axi.make_lines(id, clean(c), 1, 0, env.rng));
    env.axi.write(env.axi.make_lines(id, snooped(c), 1, 0, env.rng));
    env.axi.write(env.axi.make_lines(id, hammered(c), 1, 0, env.rng));
    waiting.insert(hammered(c));
  }
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) { waiting.erase(event.line); });
  env.run_until([&] { return waiting.empty(); }, 400000, "hammered lines of every chain");
  env.agents.stop_hammer();
  env.axi.w_gate = nullptr;
  settle(env);

  const HomeStats& stats = env.home.stats();
  expect(env, stats.answers[kSrInv] >= static_cast<uint64_t>(2 * chains), "%llu INV answers, expected at least %d",
         static_cast<unsigned long long>(stats.answers[kSrInv]), 2 * chains);
  note(env, "%llu INV and %llu WB_PEND answers", static_cast<unsigned long long>(stats.answers[kSrInv]),
       static_cast<unsigned long long>(stats.answers[kSrWbPend]));
}

// the write-data channel is held until the commit queue fills; when it opens, reads of lines
// still queued are served from the buffer while the queue takes the read port every cycle
TB_TEST(t_cover_aged_read, 800000) {
  start(env);
  const uint64_t base = 0xE10000;
  const int bursts = 48;
  const int lines = 8;
  const uint64_t hold_start = env.cycle() + 1;
  const uint64_t hold_cycles = 400;
  env.home.config().wd_hold.push_back({hold_start, hold_cycles});

  std::vector<uint64_t> order;
  for (int k = 0; k < bursts; k++) {
    env.axi.write(env.axi.make_lines(7, base + lines * k, lines, 0, env.rng));
    for (int i = 0; i < lines; i++) order.push_back(base + lines * k + i);
  }
  size_t posted = 0;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent&, uint64_t) { posted++; });

  // reads on another ID do not wait for these writes
  env.run_until([&] { return env.cycle() >= hold_start + hold_cycles - 2; }, 100000, "the end of the hold");
  size_t queued = posted;
  for (size_t ahead : {8, 16, 24, 28}) {
    if (queued + ahead < order.size()) env.axi.read(read_of(9, addr_of(order[queued + ahead]), 0));
  }
  settle(env);
  expect(env, env.home.stats().writes == order.size(), "%llu lines posted, expected %zu",
         static_cast<unsigned long long>(env.home.stats().writes), order.size());

  // every read line is counted once, from the buffer or from the home
  uint64_t home_reads = env.apb_read(kRegCntBase + kCntStride * kCntRdHome);
  uint64_t buffer_reads = env.apb_read(kRegCntBase + kCntStride * kCntRdBuf);
  expect(env, home_reads + buffer_reads == 4, "RD_HOME %llu and RD_BUF %llu, expected 4 read lines in all",
         static_cast<unsigned long long>(home_reads), static_cast<unsigned long long>(buffer_reads));
  note(env, "%llu of 4 read lines from the buffer, issued %zu lines past the last posted line",
       static_cast<unsigned long long>(buffer_reads), queued);
}

// In rounds, the write-data channel is held while the commit queue fills, and a partial line
// waits with the old data of its GRANT_D behind 64 lines of its own ID. When the channel
// opens, reads of lines in the queue wait behind the queue's buffer reads until they age, and
// an agent read snoops the partial line, one cycle later each round, so that its INV_DATA read
// meets an aged read in one of them.
TB_TEST(t_cover_aged_snoop, 400000) {
  start(env);
  const uint64_t base = 0xE50000;
  const int rounds = 32;
  const int bursts = 48;
  const int ahead_bursts = 8;
  const int lines = 8;
  const uint64_t hold_cycles = 400;
  size_t posted = 0;
  uint64_t answers[4] = {0, 0, 0, 0};
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent&, uint64_t) { posted++; });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t, int op) { answers[op & 3]++; });

  for (int round = 0; round < rounds; round++) {
    const uint64_t first = base + static_cast<uint64_t>(round) * 0x400;
    const uint64_t ahead = first + 0x200;
    const uint64_t partial = first + 0x3ff;
    const uint64_t hold_start = env.cycle() + 1;
    env.home.config().wd_hold.push_back({hold_start, hold_cycles});
    const size_t posted_before = posted;

    std::vector<uint64_t> order;
    for (int k = 0; k < ahead_bursts; k++) {
      env.axi.write(env.axi.make_lines(11, ahead + lines * k, lines, 0, env.rng));
      for (int i = 0; i < lines; i++) order.push_back(ahead + lines * k + i);
    }
    env.axi.write(env.axi.make_write(11, addr_of(partial) + 16, 0, 4, kBurstIncr, 0, env.rng));
    for (int k = 0; k < bursts; k++) env.axi.write(env.axi.make_lines(7, first + lines * k, lines, 0, env.rng));
    const size_t total = static_cast<size_t>((bursts + ahead_bursts) * lines + 1);

    env.run_until([&] { return env.cycle() >= hold_start + hold_cycles - 2; }, 100000, "the end of the hold");
    for (size_t index : {8, 16}) env.axi.read(read_of(9, addr_of(order[index]), 0));
    env.agents.read_at(4, partial, env.cycle() + 16 + round);
    env.run_until([&] { return posted - posted_before == total; }, 100000, "the lines of the round");
  }
  settle(env);

  // a snoop that comes after the partial line's commit is answered WB_PEND
  expect(env, answers[kSrInvData] >= static_cast<uint64_t>(rounds) / 2,
         "%llu INV_DATA answers over %d rounds, expected at least half",
         static_cast<unsigned long long>(answers[kSrInvData]), rounds);
  note(env, "%llu INV_DATA and %llu WB_PEND answers over %d rounds",
       static_cast<unsigned long long>(answers[kSrInvData]), static_cast<unsigned long long>(answers[kSrWbPend]),
       rounds);
}

// poison on the first, a middle and the last beat of multi-beat bursts, and on a single beat
TB_TEST(t_cover_poison_beats, 400000) {
  start(env);
  const uint64_t base = 0xE20000;
  for (int k = 0; k < 4; k++) {
    WriteBurst burst = env.axi.make_write(11 + k, addr_of(base + 8 * k), 3, 6, kBurstIncr, 0, env.rng);
    for (auto& beat : burst.beats) beat.poison = false;
    if (k < 3) burst.beats[k == 0 ? 0 : (k == 1 ? 1 : 3)].poison = true;
    env.axi.write(std::move(burst));
  }
  WriteBurst single = env.axi.make_write(15, addr_of(base + 40) + 8, 0, 3, kBurstIncr, 0, env.rng);
  single.beats[0].poison = true;
  env.axi.write(std::move(single));
  wait_b(env, 5);
  for (int k = 0; k < 4; k++) env.axi.read(read_of(11 + k, addr_of(base + 8 * k), 3));
  settle(env);
  for (int k = 0; k < 4; k++) {
    expect(env, env.home.poisoned(base + 8 * k + (k == 0 ? 0 : (k == 1 ? 1 : 3))) == (k < 3),
           "burst %d: poison of its marked line at the home is wrong", k);
  }
}

// a reset while lines hold old data behind a full commit queue, and a reset during an upgrade
TB_TEST(t_cover_reset_states, 800000) {
  start(env);
  const uint64_t base = 0xE30000;
  const uint64_t t0 = env.cycle();
  env.home.config().grant_latency = 300;
  env.home.config().wd_hold.push_back({t0, 600});
  env.reset_hooks.push_back([&](uint64_t) { env.axi.clear_queued(); });

  // whole lines fill the commit queue while write data is held
  std::vector<uint64_t> lines;
  for (int k = 0; k < 6; k++) {
    env.axi.write(env.axi.make_lines(1, base + 8 * k, 8, 0, env.rng));
    for (int i = 0; i < 8; i++) lines.push_back(base + 8 * k + i);
  }

  // partial lines take OWN_D after their data and hold the GRANT_D data behind the full queue
  for (int k = 0; k < 8; k++) {
    env.axi.write(env.axi.make_write(2, addr_of(base + 0x100 + k) + 32, 0, 5, kBurstIncr, 0, env.rng));
    lines.push_back(base + 0x100 + k);
  }
  env.run_until([&] { return env.cycle() >= t0 + 450; }, 1000, "grants before the reset");
  size_t held = 0;
  for (uint64_t line : lines) held += env.home.bridge_owns(line);
  expect(env, held > 0, "the bridge held no line when reset was asserted");
  env.assert_reset(2);
  env.run_until([&] { return !env.in_reset(); }, 100, "end of reset");
  for (uint64_t line : lines) {
    expect(env, !env.home.bridge_owns(line), "line 0x%llx still held after reset", static_cast<unsigned long long>(line));
  }
  env.axi.write(env.axi.make_lines(1, base, 8, 0, env.rng));
  env.run_until([&] { return env.axi.idle(); }, 20000, "writes after the first reset");

  // a covered line with strobe holes, its W sent after its GRANT, upgrades with OWN_D
  const uint64_t holed_line = base + 0x200;
  bool granted = false;
  uint64_t upgrade = 0;
  env.home.grant_hooks.push_back([&](uint64_t, uint64_t line, int, int) { granted = granted || line == holed_line; });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line == holed_line && event.op == kReqOwnD && !upgrade) upgrade = cycle;
  });
  env.axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return granted; };
  WriteBurst holed = env.axi.make_lines(3, holed_line, 1, 0, env.rng);
  holed.beats[0].strb = 0x00ffffffffffff00ull;
  env.axi.write(std::move(holed));
  env.run_until([&] { return upgrade != 0; }, 5000, "the upgrade request");
  env.step(50);
  expect(env, env.home.bridge_owns(holed_line), "the bridge did not hold the line during its upgrade");
  env.assert_reset(1);
  env.run_until([&] { return !env.in_reset(); }, 100, "end of reset");
  env.axi.w_gate = nullptr;
  expect(env, !env.home.bridge_owns(holed_line), "line still held after reset");

  env.axi.write(env.axi.make_write(2, addr_of(base + 0x100) + 32, 0, 5, kBurstIncr, 0, env.rng));
  settle(env);
  note(env, "%zu lines held at the first reset", held);
}

// covered lines with strobe holes, written while the request channel is held off, ask OWN_D once
TB_TEST(t_cover_covered_own, 200000) {
  start(env);
  const uint64_t base = 0xE40000;
  const int count = 4;
  env.home.config().req_hold.push_back({env.cycle() + 1, 60});
  std::map<uint64_t, int> first_op;
  std::map<uint64_t, int> requests;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op != kReqRdOnce && event.line >= base && event.line < base + count) {
      first_op.emplace(event.line, event.op);
      requests[event.line]++;
    }
  });
  for (int k = 0; k < count; k++) {
    WriteBurst holed = env.axi.make_lines(5, base + k, 1, 0, env.rng);
    holed.beats[0].strb = 0x00ffffffffffff00ull;
    env.axi.write(std::move(holed));
  }
  settle(env);
  // the data with its holes is written before the channel opens, so the first request is OWN_D
  for (int k = 0; k < count; k++) {
    auto it = first_op.find(base + k);
    expect(env, it != first_op.end() && it->second == kReqOwnD, "covered line 0x%llx first asked %s, expected OWN_D",
           static_cast<unsigned long long>(base + k), it == first_op.end() ? "nothing" : req_name(it->second));
    expect(env, requests[base + k] == 1, "covered line 0x%llx sent %d requests, expected one",
           static_cast<unsigned long long>(base + k), requests[base + k]);
  }
}

// read-only registers ignore writes without PSLVERR, and WIN_CTRL takes only its strobed bytes
TB_TEST(t_cover_regs, 100000) {
  start(env);
  const uint32_t cnt_hi = kRegCntBase + 4;
  const std::pair<uint32_t, uint32_t> registers[] = {
      {kRegId, kIdValue}, {kRegParam0, 0x10100080}, {kRegParam1, 0x08400080}, {cnt_hi, 0}};
  for (const auto& reg : registers) {
    expect(env, !env.apb_write(reg.first, 0xa5a5a5a5), "write to 0x%03x gave PSLVERR", reg.first);
    bool slverr = false;
    uint32_t value = env.apb_read(reg.first, &slverr);
    expect(env, value == reg.second && !slverr, "0x%03x reads 0x%08x slverr %d after a write, expected 0x%08x",
           reg.first, value, slverr, reg.second);
  }

  const uint32_t win_ctrl = kRegWinBase + kWinStride * 3 + 16;
  struct Write {
    uint8_t strobe;
    uint32_t data;
    uint32_t expected;
  };
  const Write writes[] = {{0x1, 0x0000051f, 0x0001}, {0x2, 0x00000900, 0x0901}, {0x0, 0x00000000, 0x0901},
                          {0xc, 0xffff0000, 0x0901}};
  for (const auto& write : writes) {
    env.apb_write(win_ctrl, write.data, write.strobe);
    uint32_t value = env.apb_read(win_ctrl);
    expect(env, value == write.expected, "WIN_CTRL(3) reads 0x%08x after writing 0x%08x with strobes 0x%x, expected 0x%08x",
           value, write.data, write.strobe, write.expected);
  }
  env.apb_write(win_ctrl, 0);
  settle(env);
}

}  // namespace tb
