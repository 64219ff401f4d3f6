#include <map>
#include <set>

#include "tb_streams.h"
#include "tb_tests.h"

namespace tb {

namespace {

uint32_t win_reg(int window, int index) { return kRegWinBase + kWinStride * window + 4 * index; }
uint32_t cnt_lo(int counter) { return kRegCntBase + kCntStride * counter; }

void check_reg(Env& env, uint32_t addr, uint32_t expected, const char* name) {
  bool slverr = false;
  uint32_t value = env.apb_read(addr, &slverr);
  expect(env, value == expected && !slverr, "%s (0x%03x) read 0x%08x slverr %d, expected 0x%08x", name, addr, value,
         slverr, expected);
}

// counts of the events behind each counter, from the ports
struct PortCounts {
  uint64_t value[kNumCounters] = {};
  std::map<uint64_t, int> losses;
};

void window(Env& env, int index, uint64_t first, uint64_t last, int core, bool enable) {
  env.apb_write(win_reg(index, 0), static_cast<uint32_t>(addr_of(first)));
  env.apb_write(win_reg(index, 1), static_cast<uint32_t>(addr_of(first) >> 32));
  env.apb_write(win_reg(index, 2), static_cast<uint32_t>(addr_of(last)));
  env.apb_write(win_reg(index, 3), static_cast<uint32_t>(addr_of(last) >> 32));
  env.apb_write(win_reg(index, 4), (enable ? 1u : 0u) | static_cast<uint32_t>(core) << 8);
}

}  // namespace

TB_TEST(t_regs, 600000) {
  start(env);

  // reset values
  check_reg(env, kRegId, kIdValue, "ID");
  check_reg(env, kRegParam0, 0x10100080, "PARAM0");
  check_reg(env, kRegParam1, 0x08400080, "PARAM1");
  check_reg(env, kRegCtrl, 0x1, "CTRL");
  check_reg(env, kRegIrqStatus, 0, "IRQ_STATUS");
  check_reg(env, kRegIrqEnable, 0, "IRQ_ENABLE");
  check_reg(env, kRegPerrStatus, 0, "PERR_STATUS");
  for (int w = 0; w < kNumWindows; w++) {
    for (int i = 0; i < 5; i++) check_reg(env, win_reg(w, i), 0, "WIN");
  }
  for (int k = 0; k < kNumCounters; k++) {
    check_reg(env, cnt_lo(k), 0, "CNT_LO");
    check_reg(env, cnt_lo(k) + 4, 0, "CNT_HI");
  }

  // read-write fields, reserved bits and byte strobes
  env.apb_write(kRegIrqEnable, 0xffffffff);
  check_reg(env, kRegIrqEnable, 0x1f, "IRQ_ENABLE");
  env.apb_write(kRegIrqEnable, 0);
  env.apb_write(kRegIrqEnable, 0x1f, 0xe);
  check_reg(env, kRegIrqEnable, 0, "IRQ_ENABLE after a write without PSTRB[0]");
  env.apb_write(kRegIrqEnable, 0x15, 0x1);
  check_reg(env, kRegIrqEnable, 0x15, "IRQ_ENABLE after a write with PSTRB[0] alone");
  env.apb_write(kRegIrqEnable, 0);
  env.apb_write(win_reg(3, 0), 0xffffffff);
  check_reg(env, win_reg(3, 0), 0xffffffc0, "WIN_BASE_LO");
  env.apb_write(win_reg(3, 1), 0xaabbccdd, 0x5);
  check_reg(env, win_reg(3, 1), 0x00bb00dd, "WIN_BASE_HI strobed");
  env.apb_write(win_reg(3, 4), 0xffffffff);
  check_reg(env, win_reg(3, 4), 0x3f01, "WIN_CTRL");
  env.apb_write(win_reg(3, 4), 0, 0x1);
  check_reg(env, win_reg(3, 4), 0x3f00, "WIN_CTRL after a write of 0 with PSTRB[0] alone");
  env.apb_write(win_reg(3, 4), 0, 0x2);
  check_reg(env, win_reg(3, 4), 0, "WIN_CTRL after a write of 0 with PSTRB[1] alone");
  env.apb_write(win_reg(3, 4), 0xffffffff, 0x2);
  check_reg(env, win_reg(3, 4), 0x3f00, "WIN_CTRL after a write of ones with PSTRB[1] alone");
  env.apb_write(win_reg(3, 4), 0xffffffff, 0x1);
  check_reg(env, win_reg(3, 4), 0x3f01, "WIN_CTRL after a write of ones with PSTRB[0] alone");
  for (int i = 0; i < 5; i++) env.apb_write(win_reg(3, i), 0);
  env.apb_write(kRegCtrl, 0x2);
  check_reg(env, kRegCtrl, 0x0, "CTRL after CNT_CLR");
  env.apb_write(kRegCtrl, 0x1);
  check_reg(env, kRegCtrl, 0x1, "CTRL");
  env.apb_write(kRegCtrl, 0x0, 0xe);
  check_reg(env, kRegCtrl, 0x1, "CTRL after a write of 0 without PSTRB[0]");
  env.apb_write(kRegCtrl, 0x0, 0x1);
  check_reg(env, kRegCtrl, 0x0, "CTRL after a write of 0 with PSTRB[0] alone");
  env.apb_write(kRegCtrl, 0x1);

  // unmapped offsets and read-only registers
  for (uint32_t addr : {0x00cu, 0x014u, 0x030u, 0x0fcu, 0x114u, 0x1fcu, 0x260u, 0xffcu}) {
    bool slverr = false;
    uint32_t value = env.apb_read(addr, &slverr);
    expect(env, slverr && value == 0, "unmapped 0x%03x read 0x%08x slverr %d", addr, value, slverr);
    expect(env, env.apb_write(addr, 0x12345678), "unmapped 0x%03x write without PSLVERR", addr);
  }
  expect(env, !env.apb_write(kRegId, 0), "write to ID gave PSLVERR");
  expect(env, !env.apb_write(cnt_lo(0), 5), "write to CNT_LO gave PSLVERR");
  check_reg(env, kRegId, kIdValue, "ID after write");
  check_reg(env, cnt_lo(0), 0, "CNT_LO after write");

  // stash windows: lowest-numbered match wins, limit line included, AWUSER stash bit first
  const uint64_t base = 0xC00000;
  window(env, 2, base + 4, base + 11, 11, true);
  window(env, 5, base + 8, base + 15, 12, true);
  window(env, 6, base + 16, base + 23, 13, false);
  PortCounts counts;
  std::map<uint64_t, int> stash_core;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    counts.value[kCntCommit]++;
    if (event.op == kWdStash) {
      counts.value[kCntStash]++;
      stash_core[event.line] = event.core;
    }
    if (event.poison) counts.value[kCntPoison]++;
    counts.losses.erase(event.line);
  });
  env.home.snoop_hooks.push_back([&](uint64_t, uint64_t, int) { counts.value[kCntSnoop]++; });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int op) {
    if (op != kSrMiss) counts.value[kCntSnpHit]++;
    if (op == kSrInv || op == kSrInvData) {
      counts.value[kCntLoss]++;
      if (++counts.losses[line] == 2) counts.value[kCntStarve]++;
    }
  });
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce) counts.value[kCntRdHome]++;
  });
  env.axi.b_hooks.push_back([&](uint64_t, int, int resp) {
    if (resp == kRespSlverr) counts.value[kCntBerr]++;
  });
  uint64_t read_lines = 0;
  std::deque<std::vector<BeatLanes>> reads_open;
  size_t beat_in_read = 0;
  bool line_error = false;
  env.axi.r_hooks.push_back([&](uint64_t, const REvent& beat) {
    if (reads_open.empty()) return;
    const auto& lanes = reads_open.front();
    line_error = line_error || beat.resp == kRespSlverr;
    bool line_end = beat_in_read + 1 == lanes.size() || lanes[beat_in_read + 1].line != lanes[beat_in_read].line;
    if (line_end) {
      read_lines++;
      if (line_error) counts.value[kCntRerr]++;
      line_error = false;
    }
    if (++beat_in_read == lanes.size()) {
      reads_open.pop_front();
      beat_in_read = 0;
    }
  });
  auto read = [&](const ArEvent& ar) {
    reads_open.push_back(beat_lanes(ar.addr, ar.len, ar.size, ar.burst));
    env.axi.read(ar);
  };

  env.axi.write(env.axi.make_lines(1, base, 24, 0, env.rng));
  env.axi.write(env.axi.make_lines(2, base + 32, 4, 1 << kAwuserStash | 21 << kAwuserCoreLsb, env.rng));
  wait_b(env, 2);
  for (int i = 0; i < 24; i++) {
    uint64_t line = base + i;
    int expected = i >= 4 && i <= 11 ? 11 : (i >= 12 && i <= 15 ? 12 : -1);
    int seen = stash_core.count(line) ? stash_core[line] : -1;
    expect(env, seen == expected, "line 0x%llx stashed to core %d, expected %d", static_cast<unsigned long long>(line),
           seen, expected);
  }
  for (int i = 0; i < 4; i++) {
    expect(env, env.home.core_holds(21, base + 32 + i), "core 21 does not hold AWUSER-stashed line 0x%llx",
           static_cast<unsigned long long>(base + 32 + i));
  }

  // stash off: nothing is stashed
  env.apb_write(kRegCtrl, 0);
  env.axi.write(env.axi.make_lines(3, base + 40, 4, 1 << kAwuserStash | 21 << kAwuserCoreLsb, env.rng));
  env.axi.write(env.axi.make_lines(3, base + 4, 2, 0, env.rng));
  wait_b(env, 4);
  expect(env, !stash_core.count(base + 40), "line stashed with CTRL.STASH_EN clear");
  env.apb_write(kRegCtrl, 1);

  // poison, snoops, reads from the home and from the buffer
  WriteBurst poisoned = env.axi.make_lines(4, base + 48, 2, 0, env.rng);
  poisoned.beats[0].poison = true;
  env.axi.write(std::move(poisoned));
  env.home.set_poison(base + 64, true);
  read(read_of(5, addr_of(base + 64), 1));
  env.agents.hammer(6, base + 80, 0);
  env.axi.write(env.axi.make_lines(7, base + 80, 1, 0, env.rng));
  RateConfig traffic_config;
  traffic_config.lines = 400;
  traffic_config.snoop_percent = 10;
  traffic_config.base_line = 0xC10000;
  RateTraffic traffic(env, traffic_config);
  env.home.config().wd_hold.push_back({env.cycle() + 100, 300});
  env.axi.write(env.axi.make_lines(8, base + 96, 4, 0, env.rng));
  read(read_of(8, addr_of(base + 96), 3));
  env.run_until([&] { return traffic.generated_all() && env.axi.idle(); }, 100000, "counter traffic");
  env.agents.stop_hammer();
  env.drain(50000);
  counts.value[kCntRdBuf] = read_lines - counts.value[kCntRdHome];

  // protocol errors: messages for tags that are not waiting
  env.home.inject(kReqOwn, 77, base, false);
  env.step(4);
  check_reg(env, kRegPerrStatus, 0x1 | 77 << 8, "PERR_STATUS after GRANT");
  env.home.inject(kReqOwnD, 5, base, false);
  env.step(4);
  check_reg(env, kRegPerrStatus, 0x3 | 5 << 8, "PERR_STATUS after GRANT_D");
  env.home.inject(kReqOwn, 10, base, false);
  env.home.inject(kReqRdOnce, 11, base, false);
  env.step(4);
  check_reg(env, kRegPerrStatus, 0x7 | 11 << 8, "PERR_STATUS after GRANT and RD_DATA together");
  counts.value[kCntPerr] = 3;
  env.apb_write(kRegPerrStatus, 0x7, 0xe);
  check_reg(env, kRegPerrStatus, 0x7 | 11 << 8, "PERR_STATUS after a clear without PSTRB[0]");
  env.apb_write(kRegPerrStatus, 0x7, 0x1);
  check_reg(env, kRegPerrStatus, 11 << 8, "PERR_STATUS after clear");

  // counters against the events seen at the ports
  const char* names[kNumCounters] = {"COMMIT", "STASH",   "BERR",    "RERR",   "POISON", "SNOOP",
                                     "SNP_HIT", "LOSS",   "STARVE",  "RD_HOME", "RD_BUF", "PERR"};
  for (int k = 0; k < kNumCounters; k++) {
    uint64_t value = read_counter(env, k);
    expect(env, value == counts.value[k], "counter %s reads %llu, the ports show %llu", names[k],
           static_cast<unsigned long long>(value), static_cast<unsigned long long>(counts.value[k]));
  }
  // the high word is shared and latched by the last CNT_LO read
  env.apb_read(cnt_lo(kCntCommit));
  check_reg(env, cnt_lo(kCntSnoop) + 4, 0, "CNT_HI after another counter's CNT_LO");

  // interrupts
  uint32_t status = env.apb_read(kRegIrqStatus);
  uint32_t expected_status = 1u << 0 | (counts.value[kCntBerr] ? 1u << 1 : 0) | (counts.value[kCntRerr] ? 1u << 2 : 0) |
                             (counts.value[kCntPoison] ? 1u << 3 : 0) | (counts.value[kCntStarve] ? 1u << 4 : 0);
  expect(env, status == expected_status, "IRQ_STATUS 0x%02x, expected 0x%02x", status, expected_status);
  env.step(2);
  expect(env, !env.ports().o_irq, "o_irq high with IRQ_ENABLE clear");
  env.apb_write(kRegIrqEnable, 0x1);
  env.step(2);
  expect(env, env.ports().o_irq, "o_irq low with PERR pending and enabled");
  env.apb_write(kRegIrqStatus, 0x1f, 0xe);
  env.step(2);
  check_reg(env, kRegIrqStatus, expected_status, "IRQ_STATUS after a clear without PSTRB[0]");
  expect(env, env.ports().o_irq, "o_irq low after a clear without PSTRB[0]");
  env.apb_write(kRegIrqStatus, 0x1f, 0x1);
  env.step(2);
  check_reg(env, kRegIrqStatus, 0, "IRQ_STATUS after clear");
  expect(env, !env.ports().o_irq, "o_irq high after IRQ_STATUS clear");

  // clearing the counters
  env.apb_write(kRegCtrl, 0x3, 0xe);
  expect(env, read_counter(env, kCntCommit) == counts.value[kCntCommit],
         "counter COMMIT changed by CTRL.CNT_CLR written without PSTRB[0]");
  env.apb_write(kRegCtrl, 0x3, 0x1);
  for (int k = 0; k < kNumCounters; k++) check_reg(env, cnt_lo(k), 0, "counter after CNT_CLR");

  // reset returns every register to its reset value
  env.apb_write(kRegIrqEnable, 0x1f);
  window(env, 0, base, base + 1, 3, true);
  env.reset(2);
  check_reg(env, kRegIrqEnable, 0, "IRQ_ENABLE after reset");
  check_reg(env, win_reg(0, 4), 0, "WIN_CTRL after reset");
  check_reg(env, kRegCtrl, 1, "CTRL after reset");
  settle(env);
  note(env, "%llu lines, %llu read lines, counters compared", static_cast<unsigned long long>(counts.value[kCntCommit]),
       static_cast<unsigned long long>(read_lines));
}

}  // namespace tb
