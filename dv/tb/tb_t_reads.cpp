#include <vector>

#include "tb_tests.h"

namespace tb {

// poisoned lines read while other reads take read slots: poisoned RD_DATA waiting behind a slow
// R channel, and poisoned writes copied from the buffer after an RD_ONCE of another line. Every
// beat of a poisoned line ends SLVERR (Benitoite-IOCB interface, Reads and R).
TB_TEST(t_reads_poison, 400000) {
  start(env);
  const uint64_t base = 0xE70000;
  const int lines = 48;
  for (int i = 0; i < lines; i += 2) env.home.set_poison(base + i, true);

  std::vector<int> resp;
  env.axi.r_hooks.push_back([&](uint64_t, const REvent& beat) { resp.push_back(beat.resp); });

  // one single-beat read per ID, so R comes back in AR order
  env.axi.config().r_ready_percent = 10;
  for (int i = 0; i < lines; i++) env.axi.read(read_of(1 + i, addr_of(base + i), 0));
  env.run_until([&] { return resp.size() >= static_cast<size_t>(lines) / 2; }, 100000, "half of the R beats");
  env.axi.config().r_ready_percent = 100;
  settle(env);

  expect(env, resp.size() == static_cast<size_t>(lines), "%zu R beats for %d single-beat reads", resp.size(), lines);
  for (size_t i = 0; i < resp.size() && i < static_cast<size_t>(lines); i++) {
    int want = i % 2 == 0 ? kRespSlverr : kRespOkay;
    expect(env, resp[i] == want, "read %zu of line 0x%llx ended RRESP %d, expected %d", i,
           static_cast<unsigned long long>(base + i), resp[i], want);
  }

  // poisoned full lines committed and held in the buffer while write data is held off
  const uint64_t held = base + 0x100;
  const int held_lines = 8;
  int home_reads = 0;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce && event.line >= held && event.line < held + held_lines) home_reads++;
  });
  resp.clear();
  env.home.config().wd_hold.push_back({env.cycle() + 1, 3000});
  WriteBurst burst = env.axi.make_lines(5, held, held_lines, 0, env.rng);
  for (auto& beat : burst.beats) beat.poison = true;
  env.axi.write(std::move(burst));
  env.step(400);

  // an RD_ONCE of another line takes a read slot first
  env.axi.read(read_of(9, addr_of(base + 0x200), 0));
  env.run_until([&] { return !resp.empty(); }, 5000, "the RD_ONCE line");
  for (int i = 0; i < held_lines; i++) env.axi.read(read_of(5, addr_of(held + i), 0));
  env.run_until([&] { return resp.size() >= static_cast<size_t>(1 + held_lines); }, 5000, "the held lines");
  settle(env);

  expect(env, home_reads == 0, "%d RD_ONCE for poisoned lines held in the buffer", home_reads);
  expect(env, resp.size() == static_cast<size_t>(1 + held_lines), "%zu R beats, expected %d", resp.size(),
         1 + held_lines);
  for (size_t i = 1; i < resp.size(); i++) {
    expect(env, resp[i] == kRespSlverr, "held poisoned line 0x%llx ended RRESP %d, expected SLVERR",
           static_cast<unsigned long long>(held + i - 1), resp[i]);
  }
}

}  // namespace tb
