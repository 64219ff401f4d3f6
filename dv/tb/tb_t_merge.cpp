#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kLowerHalf = 0x00000000ffffffffull;
constexpr uint64_t kUpperHalf = 0xffffffff00000000ull;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

uint32_t counter_lo(int counter) { return kRegCntBase + kCntStride * counter; }

Line with_bytes(const Line& base, const Line& data, uint64_t mask) {
  Line out = base;
  for (int i = 0; i < kLineBytes; i++) {
    if (mask >> i & 1) out[i] = data[i];
  }
  return out;
}

bool same_bytes(const Line& a, const Line& b, uint64_t mask) {
  for (int i = 0; i < kLineBytes; i++) {
    if ((mask >> i & 1) && a[i] != b[i]) return false;
  }
  return true;
}

}  // namespace

// a read on the same ID right after a merged line commits, write data held off: the line is
// not copied from the buffer, the read sends RD_ONCE after the write posts and returns the
// merged line (Benitoite-IOCB interface, Reads and R)
TB_TEST(t_merge_read_held, 200000) {
  start(env);
  const uint64_t line = 0xF80000;
  const int id = 3;
  Line old;
  env.rng.fill(old);
  env.home.preload(line, old, false);

  uint64_t posted = 0;
  uint64_t read_request = 0;
  int read_requests = 0;
  int writes = 0;
  WdEvent write{};
  std::vector<Line> beats;
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) {
    if (event.line != line) return;
    posted = cycle;
    write = event;
    writes++;
  });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line != line || event.op != kReqRdOnce) return;
    read_request = cycle;
    read_requests++;
  });
  env.axi.r_hooks.push_back([&](uint64_t, const REvent& beat) {
    if (beat.id == id) beats.push_back(beat.data);
  });

  uint32_t copies_before = env.apb_read(counter_lo(kCntRdBuf));
  env.home.config().wd_hold.push_back({env.cycle() + 1, 600});
  WriteBurst burst = env.axi.make_write(id, addr_of(line) + 32, 0, 5, kBurstIncr, 0, env.rng);
  const Line device = burst.beats[0].data;
  const uint64_t strb = burst.beats[0].strb;
  env.axi.write(std::move(burst));
  env.axi.read(read_of(id, addr_of(line), 0));
  env.drain(50000);
  uint32_t copies = env.apb_read(counter_lo(kCntRdBuf)) - copies_before;

  const Line merged = with_bytes(old, device, strb);
  expect(env, strb == kUpperHalf, "write strobes %016llx, expected the upper half", ull(strb));
  expect(env, writes == 1 && write.be == kFullMask && write.data == merged,
         "%d writes, be %016llx, data %s the merged line", writes, ull(write.be),
         write.data == merged ? "equal to" : "other than");
  expect(env, copies == 0, "%u read lines copied from the buffer, none expected", copies);
  expect(env, read_requests == 1 && read_request > posted, "%d RD_ONCE, the last at cycle %llu, write posted at cycle %llu",
         read_requests, ull(read_request), ull(posted));
  expect(env, beats.size() == 1 && beats[0] == merged, "%zu R beats, data %s the merged line", beats.size(),
         !beats.empty() && beats[0] == merged ? "equal to" : "other than");
  settle(env);
  note(env, "write posted at cycle %llu, RD_ONCE at cycle %llu, R data equal to the merged line", ull(posted),
       ull(read_request));
}

// a covered line with holes loses once before its W data, and the agent stands ready to take
// the line again during an upgrade. A line with a loss does not upgrade, so it is written once
// as WB with its byte enables, with no second loss and no starvation (Benitoite-IOCB
// interface, Requests and Starvation)
TB_TEST(t_merge_starved_upgrade, 200000) {
  start(env);
  HomeConfig& home = env.home.config();
  const uint64_t line = 0xF90000;
  const Line initial = env.home.memory(line);
  Line agent_data;
  env.rng.fill(agent_data);

  std::vector<int> requests;
  std::vector<int> grants;
  std::vector<uint64_t> snoops;
  std::vector<int> answers;
  std::vector<WdEvent> posts;
  const size_t req_hold = home.req_hold.size();
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line != line || event.op == kReqRdOnce) return;
    requests.push_back(event.op);
    // the re-request after the first loss is taken, and any upgrade behind it is held
    if (requests.size() == 2 && home.req_hold.size() == req_hold) home.req_hold.push_back({cycle + 1, 100000});
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t granted, int, int op) {
    if (granted != line) return;
    grants.push_back(op);
    if (grants.size() == 1) env.agents.own_at(5, line, 0, Line{}, cycle + 1);
  });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t answered, int op) {
    if (answered == line) answers.push_back(op);
  });
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    if (event.line == line) posts.push_back(event);
  });
  env.axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return grants.size() >= 2; };

  // an upgrade, were one shown, would be snooped while it waits
  uint64_t upgrade_shown = 0;
  env.tickers.push_back([&](uint64_t cycle) {
    const Ports& pins = env.ports();
    if (upgrade_shown || !pins.o_hp_req_valid || pins.o_hp_req_op != kReqOwnD || pins.o_hp_req_addr != line) return;
    upgrade_shown = cycle - 1;
    env.agents.own_at(9, line, kUpperHalf, agent_data, cycle);
  });
  env.home.snoop_hooks.push_back([&](uint64_t cycle, uint64_t snooped, int) {
    if (snooped != line) return;
    snoops.push_back(cycle);
    if (snoops.size() != 2 || req_hold >= home.req_hold.size()) return;
    home.req_hold[req_hold].cycles = cycle + 4 - home.req_hold[req_hold].start;
    home.sr_hold.push_back({cycle + 3, 3});
  });

  uint32_t starve_before = env.apb_read(counter_lo(kCntStarve));
  WriteBurst burst = env.axi.make_lines(0, line, 1, 0, env.rng);
  burst.beats[0].strb = kLowerHalf;
  const Line device = burst.beats[0].data;
  env.axi.write(std::move(burst));
  wait_b(env, 1, 50000);
  env.axi.w_gate = nullptr;
  env.drain(50000);
  uint32_t starved = env.apb_read(counter_lo(kCntStarve)) - starve_before;

  const bool sequence = requests.size() == 2 && requests[0] == kReqOwn && requests[1] == kReqOwn &&
                        grants.size() == 2 && grants[1] == kReqOwn;
  expect(env, sequence, "%zu requests, %zu grants, OWN_D shown at cycle %llu; OWN twice with two GRANTs expected",
         requests.size(), grants.size(), ull(upgrade_shown));
  expect(env, !upgrade_shown, "OWN_D shown at cycle %llu by a line that has lost ownership", ull(upgrade_shown));
  expect(env, answers.size() == 1 && answers[0] == kSrInv, "%zu answers, one INV expected", answers.size());
  expect(env, starved == 0, "STARVE counted %u, 0 expected", starved);
  if (posts.size() == 1) {
    const WdEvent& post = posts[0];
    expect(env, post.op == kWdWb && post.be == kLowerHalf && same_bytes(post.data, device, kLowerHalf),
           "line written %s with be %016llx, WB with be %016llx expected", wd_name(post.op), ull(post.be),
           ull(kLowerHalf));
  } else {
    expect(env, false, "line written %zu times", posts.size());
  }
  expect(env, same_bytes(env.home.memory(line), device, kLowerHalf) &&
                  same_bytes(env.home.memory(line), initial, kUpperHalf),
         "memory of line 0x%llx is %s", ull(line), hex_line(env.home.memory(line)).c_str());
  settle(env);
  note(env, "%zu requests, %zu answers, written with byte enables %016llx", requests.size(), answers.size(),
       ull(posts.empty() ? 0 : posts[0].be));
}

}  // namespace tb
