#include <algorithm>
#include <cstdio>
#include <deque>
#include <optional>
#include <random>
#include <functional>
#include <iostream>
#include <map>
#include <string>
#include <vector>

#include "bnt_ref.h"

using namespace bnt_ref;

namespace {

Line initial_line(uint64_t laddr) {
  Line data;
  for (unsigned j = 0; j < kLineBytes; j++) data[j] = static_cast<uint8_t>(laddr * 7 + j);
  return data;
}

Line pattern(uint8_t seed) {
  Line data;
  for (unsigned j = 0; j < kLineBytes; j++) data[j] = static_cast<uint8_t>(seed + j * 3);
  return data;
}

// home memory with the write rules of the specification
struct Home {
  std::map<uint64_t, HomeLine> lines;

  HomeLine get(uint64_t laddr) {
    auto it = lines.find(laddr);
    if (it != lines.end()) return it->second;
    return HomeLine{initial_line(laddr), false};
  }

  void write(uint64_t laddr, const Line& data, Mask be, bool full, bool poison) {
    HomeLine line = get(laddr);
    if (full) be = kFullMask;
    for (unsigned j = 0; j < kLineBytes; j++)
      if ((be >> j) & 1) line.data[j] = data[j];
    if (full || poison) line.poison = poison;
    lines[laddr] = line;
  }
};

struct Bench {
  Model model;
  Home home;
  uint64_t cycle = 1;

  Bench() {
    model.set_initial_memory([](uint64_t laddr) { return HomeLine{initial_line(laddr), false}; });
    model.set_cycle(cycle);
  }

  void tick() { model.set_cycle(++cycle); }

  void aw(uint8_t id, uint64_t addr, uint8_t len, uint8_t user = 0, uint8_t size = 6, uint8_t burst = kBurstIncr) {
    model.aw(Addr{id, addr, len, size, burst, user});
  }

  void beat(const Line& data, Mask strb, bool last, bool poison = false) {
    model.w(WBeat{data, strb, poison, last});
  }

  void ar(uint8_t id, uint64_t addr, uint8_t len, uint8_t size = 6, uint8_t burst = kBurstIncr) {
    model.ar(Addr{id, addr, len, size, burst, 0});
  }

  // write-data message as the home accepts it
  void post(uint64_t laddr, const Line& data, Mask be = kFullMask, bool poison = false, WdOp op = WdOp::wb,
            uint8_t core = 0) {
    WdMsg msg;
    msg.op = op;
    msg.laddr = laddr;
    msg.be = be;
    msg.core = core;
    msg.poison = poison;
    msg.data = data;
    model.hp_write(msg, home.get(laddr));
    home.write(laddr, data, be, op == WdOp::wr_stash || be == kFullMask, poison);
    tick();
  }

  // full line with old bytes outside mask m
  Line merged(uint64_t laddr, const Line& data, Mask m) {
    Line line = home.get(laddr).data;
    for (unsigned j = 0; j < kLineBytes; j++)
      if ((m >> j) & 1) line[j] = data[j];
    return line;
  }

  void external(uint64_t laddr, const Line& data, Mask be, bool poison = false) {
    model.external_write(laddr, data, be, poison);
    home.write(laddr, data, be, be == kFullMask, poison);
    tick();
  }

  bool finish() {
    model.end_of_test();
    return model.check_memory([this](uint64_t laddr) { return home.get(laddr); });
  }
};

int passed = 0;
int failed = 0;

uint64_t failures(const Model& m) { return m.error_count(); }

void expect_clean(const char* name, const std::function<void(Bench&)>& body) {
  Bench bench;
  body(bench);
  bench.finish();
  if (bench.model.ok()) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL %s: expected no errors, got %llu\n", name,
              static_cast<unsigned long long>(failures(bench.model)));
  for (const std::string& e : bench.model.errors()) std::printf("  %s\n", e.c_str());
}

// the case must fail in check c and in no other check but also
void expect_error(const char* name, Check c, const std::function<void(Bench&)>& body, Check also = Check::count) {
  Bench bench;
  body(bench);
  bench.finish();
  const Stats& s = bench.model.stats();
  bool only = s.failed[static_cast<unsigned>(c)] > 0;
  for (unsigned k = 0; k < kNumChecks; k++)
    if (k != static_cast<unsigned>(c) && k != static_cast<unsigned>(also) && s.failed[k] > 0) only = false;
  if (only) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL %s: expected errors in %s only\n", name, check_name(c));
  for (const std::string& e : bench.model.errors()) std::printf("  %s\n", e.c_str());
}

void expect(const char* name, bool condition) {
  if (condition) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL %s\n", name);
}

// one full aligned line on id, posted and answered
void full_line(Bench& t, uint8_t id, uint64_t laddr, const Line& data, uint8_t user = 0) {
  t.aw(id, laddr << 6, 0, user);
  t.beat(data, kFullMask, true);
  t.tick();
}

constexpr Mask kLow = 0x00000000FFFFFFFFull;
constexpr Mask kHigh = 0xFFFFFFFF00000000ull;

void write_tests() {
  const Line a = pattern(0x10);
  const Line b = pattern(0x80);

  expect_clean("full line posted and answered", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_error("full line with a wrong byte", Check::wd_match, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    Line bad = a;
    bad[9] ^= 1;
    t.post(0x100, bad);
    t.model.b(1, kRespOkay);
  }, Check::mem_final);
  expect_error("line posted with no write outstanding", Check::wd_match, [&](Bench& t) { t.post(0x300, a); });
  expect_error("line posted twice", Check::wd_twice, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });

  // partial line by strobes
  expect_clean("strobe holes sent as WB with byte enables", [&](Bench& t) {
    t.aw(2, 0x200 << 6, 0);
    t.beat(a, kLow, true);
    t.post(0x200, a, kLow);
    t.model.b(2, kRespOkay);
  });
  expect_error("byte enables wider than the strobes", Check::wd_outside, [&](Bench& t) {
    t.aw(2, 0x200 << 6, 0);
    t.beat(a, kLow, true);
    t.post(0x200, a, kLow | 0x100000000ull);
    t.model.b(2, kRespOkay);
  });
  expect_error("byte enables narrower than the strobes", Check::wd_match, [&](Bench& t) {
    t.aw(2, 0x200 << 6, 0);
    t.beat(a, kLow, true);
    t.post(0x200, a, kLow >> 1);
    t.model.b(2, kRespOkay);
  }, Check::mem_final);
  expect_clean("strobe holes merged with old data", [&](Bench& t) {
    t.aw(2, 0x200 << 6, 0);
    t.beat(a, kHigh, true);
    t.post(0x200, t.merged(0x200, a, kHigh));
    t.model.b(2, kRespOkay);
  });
  expect_error("merged line with a wrong old byte", Check::wd_outside, [&](Bench& t) {
    t.aw(2, 0x200 << 6, 0);
    t.beat(a, kHigh, true);
    Line line = t.merged(0x200, a, kHigh);
    line[3] ^= 0x40;
    t.post(0x200, line);
    t.model.b(2, kRespOkay);
  });

  // unaligned burst across a 4 KiB page with partial lines at both ends
  expect_clean("unaligned burst across 4 KiB", [&](Bench& t) {
    const uint64_t start = (0x40ull << 6) - 64 * 2 + 8;  // two lines below a page boundary, offset 8
    t.aw(3, start, 2);
    t.beat(a, kFullMask << 8, false);
    t.beat(b, kFullMask, false);
    t.beat(a, 0xFF, true);
    t.post(0x3E, t.merged(0x3E, a, kFullMask << 8));
    t.post(0x3F, b);
    t.post(0x40, a, 0xFF);
    t.model.b(3, kRespOkay);
  });

  // narrow WRAP that visits one line twice gives two segments
  expect_clean("narrow WRAP writes a line twice", [&](Bench& t) {
    t.aw(4, (0x500ull << 6) + 32, 3, 0, 5, kBurstWrap);
    t.beat(a, kHigh, false);
    t.beat(b, kLow, false);
    t.beat(b, kHigh, false);
    t.beat(a, kLow, true);
    t.post(0x500, a, kHigh);
    t.post(0x501, b);
    t.post(0x500, a, kLow);
    t.model.b(4, kRespOkay);
  });
  expect_error("narrow WRAP with the second visit never posted", Check::lost, [&](Bench& t) {
    t.aw(4, (0x500ull << 6) + 32, 3, 0, 5, kBurstWrap);
    t.beat(a, kHigh, false);
    t.beat(b, kLow, false);
    t.beat(b, kHigh, false);
    t.beat(a, kLow, true);
    t.post(0x500, a, kHigh);
    t.post(0x501, b);
  });
  expect_clean("FIXED burst keeps the last beat", [&](Bench& t) {
    t.aw(5, 0x600ull << 6, 2, 0, 6, kBurstFixed);
    t.beat(a, kFullMask, false);
    t.beat(b, kLow, false);
    t.beat(a, 0xF, true);
    Line line = a;
    for (unsigned j = 4; j < 32; j++) line[j] = b[j];
    t.post(0x600, line);
    t.model.b(5, kRespOkay);
  });
  expect_clean("W beats before their AW", [&](Bench& t) {
    t.beat(a, kFullMask, true);
    t.aw(6, 0x700ull << 6, 0);
    t.post(0x700, a);
    t.model.b(6, kRespOkay);
  });
}

void order_tests() {
  const Line a = pattern(0x20);
  const Line b = pattern(0x90);

  expect_clean("strict lines in order", [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 1);
    t.beat(a, kFullMask, false);
    t.beat(b, kFullMask, true);
    t.post(0x100, a);
    t.post(0x101, b);
    t.model.b(1, kRespOkay);
  });
  expect_error("strict line before the earlier line", Check::wd_order, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 1);
    t.beat(a, kFullMask, false);
    t.beat(b, kFullMask, true);
    t.post(0x101, b);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_error("strict burst before the earlier burst of its ID", Check::wd_order, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    full_line(t, 1, 0x180, b);
    t.post(0x180, b);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespOkay);
  });
  expect_clean("other IDs are not ordered", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    full_line(t, 2, 0x180, b);
    t.post(0x180, b);
    t.model.b(2, kRespOkay);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_clean("relaxed line goes early", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    full_line(t, 1, 0x180, b, 1u << kUserRelaxed);
    t.post(0x180, b);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespOkay);
  });
  expect_error("strict line passes an earlier relaxed line", Check::wd_order, [&](Bench& t) {
    full_line(t, 1, 0x100, a, 1u << kUserRelaxed);
    full_line(t, 1, 0x180, b);
    t.post(0x180, b);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespOkay);
  });
  expect_error(
      "relaxed line passes an earlier write to its line", Check::wd_order,
      [&](Bench& t) {
        full_line(t, 1, 0x100, a);
        full_line(t, 1, 0x100, b, 1u << kUserRelaxed);
        t.post(0x100, b);
        t.post(0x100, a);
        t.model.b(1, kRespOkay);
        t.model.b(1, kRespOkay);
      },
      Check::mem_final);
}

void poison_tests() {
  const Line a = pattern(0x30);

  expect_clean("poisoned beat gives SLVERR and a poisoned WB", [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 1);
    t.beat(a, kFullMask, false, true);
    t.beat(a, kFullMask, true);
    t.post(0x100, a, kFullMask, true);
    t.post(0x101, a);
    t.model.b(1, kRespSlverr);
  });
  expect_error("poisoned beat posted clean", Check::wd_poison, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kFullMask, true, true);
    t.post(0x100, a, kFullMask, false);
    t.model.b(1, kRespSlverr);
  });
  expect_error("poisoned burst answered OKAY", Check::b_resp, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kFullMask, true, true);
    t.post(0x100, a, kFullMask, true);
    t.model.b(1, kRespOkay);
  });
  expect_clean("merged line keeps the old poison, B stays OKAY", [&](Bench& t) {
    t.external(0x100, a, 0xF, true);
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kHigh, true);
    t.post(0x100, t.merged(0x100, a, kHigh), kFullMask, true);
    t.model.b(1, kRespOkay);
  });
  expect_error("merged line drops the old poison", Check::wd_poison, [&](Bench& t) {
    t.external(0x100, a, 0xF, true);
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kHigh, true);
    t.post(0x100, t.merged(0x100, a, kHigh), kFullMask, false);
    t.model.b(1, kRespOkay);
  });
  expect_clean("partial clean WB keeps stored poison", [&](Bench& t) {
    t.external(0x100, a, 0xF, true);
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kHigh, true);
    t.post(0x100, a, kHigh, false);
    t.model.b(1, kRespOkay);
  });
  expect_error("home clears poison on a partial clean WB", Check::poison_final, [&](Bench& t) {
    t.external(0x100, a, 0xF, true);
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kHigh, true);
    t.post(0x100, a, kHigh, false);
    t.model.b(1, kRespOkay);
    t.home.lines[0x100].poison = false;
  });
  expect_clean("full clean write clears poison", [&](Bench& t) {
    t.external(0x100, a, 0xF, true);
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    HomeLine line;
    Mask known = 0;
    bool poison_known = false;
    t.model.mirror(0x100, line, known, poison_known);
    expect("mirror poison cleared", !line.poison && poison_known);
  });
}

void stash_tests() {
  const Line a = pattern(0x40);
  const uint8_t stash5 = (1u << kUserStash) | (5u << kUserCoreLsb);

  expect_clean("AWUSER stash goes as WR_STASH to its core", [&](Bench& t) {
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a, kFullMask, false, WdOp::wr_stash, 5);
    t.model.b(1, kRespOkay);
  });
  expect_error("WR_STASH to the wrong core", Check::wd_stash, [&](Bench& t) {
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a, kFullMask, false, WdOp::wr_stash, 4);
    t.model.b(1, kRespOkay);
  });
  expect_error("full stash line sent as WB", Check::wd_stash, [&](Bench& t) {
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_error("WR_STASH with no target", Check::wd_stash, [&](Bench& t) {
    t.model.set_stash_enable(false);
    full_line(t, 1, 0x100, a);
    t.post(0x100, a, kFullMask, false, WdOp::wr_stash, 0);
    t.model.b(1, kRespOkay);
  });
  expect_clean("window steers a line when STASH_EN is set", [&](Bench& t) {
    t.model.apb_write(0x100 + 32 * 2, 0x0FC0);       // base line 0x3F
    t.model.apb_write(0x100 + 32 * 2 + 8, 0x1000);   // limit line 0x40
    t.model.apb_write(0x100 + 32 * 2 + 16, 0x0901);  // enabled, core 9
    t.model.apb_write(0x100 + 32 * 3 + 8, 0xFFFFFFC0);
    t.model.apb_write(0x100 + 32 * 3 + 16, 0x0301);  // covers everything, core 3
    t.aw(1, 0x3Eull << 6, 2);
    t.beat(a, kFullMask, false);
    t.beat(a, kFullMask, false);
    t.beat(a, kFullMask, true);
    t.post(0x3E, a, kFullMask, false, WdOp::wr_stash, 3);
    t.post(0x3F, a, kFullMask, false, WdOp::wr_stash, 9);
    t.post(0x40, a, kFullMask, false, WdOp::wr_stash, 9);
    t.model.b(1, kRespOkay);
  });
  expect_clean("windows ignored when STASH_EN is clear", [&](Bench& t) {
    t.model.set_window(0, Window{true, 9, 0, 0xFFFF});
    t.model.apb_write(0x010, 0);
    t.tick();
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_clean("reset restores STASH_EN and clears the windows", [&](Bench& t) {
    t.model.set_stash_enable(false);
    t.model.set_window(0, Window{true, 9, 0, 0xFFFF});
    t.model.reset_assert();
    t.model.reset_release();
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_clean("STASH_EN clear also disables AWUSER stash", [&](Bench& t) {
    t.model.apb_write(0x010, 0);
    t.tick();
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_error("AWUSER stash honoured with STASH_EN clear", Check::wd_stash, [&](Bench& t) {
    t.model.apb_write(0x010, 0);
    t.tick();
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a, kFullMask, false, WdOp::wr_stash, 5);
    t.model.b(1, kRespOkay);
  });
  expect_clean("STASH_EN cleared while the line is in flight", [&](Bench& t) {
    full_line(t, 1, 0x100, a, stash5);
    full_line(t, 1, 0x101, a, stash5);
    t.model.apb_write(0x010, 0);
    t.tick();
    t.post(0x100, a, kFullMask, false, WdOp::wr_stash, 5);
    t.post(0x101, a);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespOkay);
  });
  expect_error("STASH_EN cleared before the AW", Check::wd_stash, [&](Bench& t) {
    t.model.apb_write(0x010, 0);
    t.tick();
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a, kFullMask, false, WdOp::wr_stash, 5);
    t.model.b(1, kRespOkay);
  });
  expect_error("WR_STASH without all byte enables", Check::wd_stash, [&](Bench& t) {
    full_line(t, 1, 0x100, a, stash5);
    t.post(0x100, a, kFullMask >> 1, false, WdOp::wr_stash, 5);
    t.model.b(1, kRespOkay);
  });
  expect_error("poisoned stash line stashed", Check::wd_stash, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0, stash5);
    t.beat(a, kFullMask, true, true);
    t.post(0x100, a, kFullMask, true, WdOp::wr_stash, 5);
    t.model.b(1, kRespSlverr);
  });
  expect_clean("poisoned stash line sent as WB", [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0, stash5);
    t.beat(a, kFullMask, true, true);
    t.post(0x100, a, kFullMask, true);
    t.model.b(1, kRespSlverr);
  });
  expect_clean("partial stash line as WB with byte enables", [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0, stash5);
    t.beat(a, kLow, true);
    t.post(0x100, a, kLow);
    t.model.b(1, kRespOkay);
  });
  expect_clean("merged stash line stashed", [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0, stash5);
    t.beat(a, kLow, true);
    t.post(0x100, t.merged(0x100, a, kLow), kFullMask, false, WdOp::wr_stash, 5);
    t.model.b(1, kRespOkay);
  });
}

void b_tests() {
  const Line a = pattern(0x50);

  expect_error("B before the last line is posted", Check::b_resp, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 1);
    t.beat(a, kFullMask, false);
    t.beat(a, kFullMask, true);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.post(0x101, a);
  });
  expect_error("B in the cycle of the last post", Check::b_resp, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    WdMsg msg;
    msg.laddr = 0x100;
    msg.be = kFullMask;
    msg.data = a;
    t.model.hp_write(msg, t.home.get(0x100));
    t.home.write(0x100, a, kFullMask, true, false);
    t.model.b(1, kRespOkay);
  });
  expect_error("B for an ID with nothing outstanding", Check::b_resp, [&](Bench& t) { t.model.b(7, kRespOkay); });
  expect_clean("B per ID in AW order", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.aw(1, 0x101ull << 6, 0);
    t.beat(a, kFullMask, true, true);
    t.post(0x100, a);
    t.post(0x101, a, kFullMask, true);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespSlverr);
  });
  expect_error("B of one ID out of AW order", Check::b_resp, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.aw(1, 0x101ull << 6, 0);
    t.beat(a, kFullMask, true, true);
    t.post(0x100, a);
    t.post(0x101, a, kFullMask, true);
    t.model.b(1, kRespSlverr);
    t.model.b(1, kRespOkay);
  });
  expect_error("missing B at end of test", Check::lost, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
  });
  expect_error("segment never posted", Check::lost, [&](Bench& t) { full_line(t, 1, 0x100, a); });
}

void read_tests() {
  const Line a = pattern(0x60);
  const Line b = pattern(0xA0);
  auto rbeat = [](uint8_t id, const Line& data, bool last, uint8_t resp = kRespOkay) {
    return RBeat{id, data, resp, last};
  };

  expect_clean("read of untouched memory", [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.home_read(0x100, t.home.get(0x100));
    t.model.r(rbeat(1, initial_line(0x100), true));
  });
  expect_clean("read sees the earlier write of its ID", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.home_read(0x100, t.home.get(0x100));
    t.model.r(rbeat(1, a, true));
  });
  expect_error("read returns data older than the write of its ID", Check::r_data, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.r(rbeat(1, initial_line(0x100), true));
  });
  expect_error("home answers the read before the write it follows", Check::rd_order, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.home_read(0x100, t.home.get(0x100));
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.r(rbeat(1, a, true));
  });
  expect_clean("read served from a full line not yet posted", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.r(rbeat(1, a, true));
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_clean("another ID's write may be seen or not", [&](Bench& t) {
    full_line(t, 2, 0x100, a);
    t.ar(1, 0x100ull << 6, 1);
    t.tick();
    t.model.home_read(0x100, t.home.get(0x100));
    t.model.r(rbeat(1, initial_line(0x100), false));
    t.post(0x100, a);
    t.model.b(2, kRespOkay);
    t.model.home_read(0x101, t.home.get(0x101));
    t.model.r(rbeat(1, initial_line(0x101), true));
  });
  expect_clean("a write posted before the AR cycle is seen", [&](Bench& t) {
    full_line(t, 2, 0x100, a);
    t.post(0x100, a);
    t.model.b(2, kRespOkay);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.home_read(0x100, t.home.get(0x100));
    t.model.r(rbeat(1, a, true));
  });
  expect_error("a write posted before the AR cycle is missed", Check::r_data, [&](Bench& t) {
    full_line(t, 2, 0x100, a);
    t.post(0x100, a);
    t.model.b(2, kRespOkay);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.r(rbeat(1, initial_line(0x100), true));
  });
  expect_error("two beats of one line from two versions", Check::r_data, [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 1, 5);
    t.tick();
    t.model.r(rbeat(1, initial_line(0x100), false));
    t.external(0x100, b, kFullMask);
    t.model.r(rbeat(1, b, true));
  });
  expect_clean("narrow read carries the whole line", [&](Bench& t) {
    t.ar(1, (0x100ull << 6) + 4, 1, 2);
    t.tick();
    t.model.r(rbeat(1, initial_line(0x100), false));
    t.model.r(rbeat(1, initial_line(0x100), true));
  });
  expect_error("narrow read wrong outside its lanes", Check::r_data, [&](Bench& t) {
    t.ar(1, (0x100ull << 6) + 4, 0, 2);
    t.tick();
    Line data = initial_line(0x100);
    data[40] ^= 1;
    t.model.r(rbeat(1, data, true));
  });
  expect_clean("AW and AR of one ID in one cycle, AR reported first", [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 0);
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kFullMask, true);
    t.tick();
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.home_read(0x100, t.home.get(0x100));
    t.model.r(rbeat(1, a, true));
  });
  expect_error("AW and AR of one ID in one cycle, read misses the write", Check::r_data, [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 0);
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kFullMask, true);
    t.tick();
    t.model.r(rbeat(1, initial_line(0x100), true));
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_clean("AW of the ID after the AR is order free", [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kFullMask, true);
    t.tick();
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.model.r(rbeat(1, initial_line(0x100), true));
  });
  expect_clean("poisoned line read as SLVERR", [&](Bench& t) {
    t.external(0x100, a, kFullMask, true);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.r(rbeat(1, a, true, kRespSlverr));
  });
  expect_error("poisoned line read as OKAY", Check::r_data, [&](Bench& t) {
    t.external(0x100, a, kFullMask, true);
    t.ar(1, 0x100ull << 6, 0);
    t.tick();
    t.model.r(rbeat(1, a, true, kRespOkay));
  });
  expect_error("R ahead of an older read", Check::r_data, [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 0);
    t.ar(2, 0x200ull << 6, 0);
    t.tick();
    t.model.r(rbeat(2, initial_line(0x200), true));
    t.model.r(rbeat(1, initial_line(0x100), true));
  });
  expect_error("RLAST on the wrong beat", Check::r_data, [&](Bench& t) {
    t.ar(1, 0x100ull << 6, 1);
    t.tick();
    t.model.r(rbeat(1, initial_line(0x100), true));
    t.model.r(rbeat(1, initial_line(0x101), true));
  });
}

void memory_tests() {
  const Line a = pattern(0x70);
  const Line b = pattern(0xB0);
  const Line c = pattern(0xD0);

  expect_clean("two IDs write one line in allocation order", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    full_line(t, 2, 0x100, b);
    t.post(0x100, a);
    t.post(0x100, b);
    t.model.b(1, kRespOkay);
    t.model.b(2, kRespOkay);
    expect("later value only", t.model.byte_candidates(0x100ull << 6) == std::vector<uint8_t>{b[0]});
  });
  expect_error(
      "two IDs write one line against allocation order", Check::wd_order,
      [&](Bench& t) {
        full_line(t, 1, 0x100, a);
        full_line(t, 2, 0x100, b);
        t.post(0x100, b);
        t.post(0x100, a);
        t.model.b(1, kRespOkay);
        t.model.b(2, kRespOkay);
      },
      Check::mem_final);
  expect_error("home keeps a value no legal order gives", Check::mem_final, [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    full_line(t, 1, 0x100, b);
    t.post(0x100, a);
    t.post(0x100, b);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespOkay);
    t.home.lines[0x100].data = a;
  });
  expect_clean("later write of a chain wins", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    full_line(t, 1, 0x100, b);
    t.post(0x100, a);
    t.post(0x100, b);
    t.model.b(1, kRespOkay);
    t.model.b(1, kRespOkay);
    expect("one value allowed", t.model.byte_candidates((0x100ull << 6) + 5) == std::vector<uint8_t>{b[5]});
  });
  expect_clean("concurrent external write is a candidate", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.external(0x100, c, kFullMask);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    expect("external value allowed", t.model.byte_candidates(0x100ull << 6).size() == 2);
  });
  expect_clean("external write after the post wins", [&](Bench& t) {
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
    t.external(0x100, c, kFullMask);
    expect("only the external value", t.model.byte_candidates(0x100ull << 6) == std::vector<uint8_t>{c[0]});
  });
  expect_error("home reports a line the writes cannot give", Check::home_state, [&](Bench& t) {
    t.home.lines[0x100] = HomeLine{c, false};
    full_line(t, 1, 0x100, a);
    t.post(0x100, a);
    t.model.b(1, kRespOkay);
  });
  expect_error("home memory corrupted after the writes", Check::mem_final, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 0);
    t.beat(a, kLow, true);
    t.post(0x100, a, kLow);
    t.model.b(1, kRespOkay);
    t.home.lines[0x100].data[40] ^= 0xFF;
  });
}

void reset_tests() {
  const Line a = pattern(0x11);

  expect_clean("reset drops segments not posted", [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 1);
    t.beat(a, kFullMask, false);
    t.beat(a, kFullMask, true);
    t.post(0x100, a);
    expect("line still at risk", t.model.line_at_risk(0x101) && !t.model.line_at_risk(0x100));
    t.model.reset_assert();
    expect("nothing at risk after reset", t.model.lines_at_risk().empty());
    t.model.reset_release();
    full_line(t, 1, 0x101, a);
    t.post(0x101, a);
    t.model.b(1, kRespOkay);
  });
  expect_error("AW accepted during reset", Check::axi_use, [&](Bench& t) {
    t.model.reset_assert();
    full_line(t, 1, 0x100, a);
    t.model.reset_assert();
    t.model.reset_release();
  });
  expect_error("WLAST on the wrong beat", Check::axi_use, [&](Bench& t) {
    t.aw(1, 0x100ull << 6, 1);
    t.beat(a, kFullMask, true);
    t.beat(a, kFullMask, true);
    t.post(0x100, a);
    t.post(0x101, a);
    t.model.b(1, kRespOkay);
  });
}


// random legal traffic from an ideal bridge, then the same with one fault injected
class Sim {
public:
  Sim(uint64_t seed, int fault) : rng_(seed), fault_(fault) {
    t_.model.set_window(1, Window{true, 12, 0x40, 0x47});
  }

  uint64_t run(int bursts) {
    while (issued_ < bursts || open_segments() || !reads_.empty() || waiting_b()) {
      t_.tick();
      const unsigned roll = pick(100);
      if (roll < 25 && issued_ < bursts) new_burst();
      else if (roll < 60) post_one();
      else if (roll < 72) answer_b();
      else if (roll < 80 && issued_ < bursts) new_read();
      else if (roll < 92) serve_read();
      else if (roll < 95) external();
      else if (roll < 96 && !reset_done_ && issued_ > bursts / 2) reset();
      if (++cycles_ > 200000) break;
    }
    t_.tick();
    t_.finish();
    return t_.model.error_count();
  }

  const Model& model() const { return t_.model; }

private:
  struct PSeg {
    uint8_t id;
    uint64_t laddr;
    Line data{};
    Mask strb = 0;
    bool poison = false, relaxed = false, posted = false, lost = false;
    std::optional<uint8_t> target;
    uint64_t post_cycle = 0;
  };
  struct PBurst {
    uint8_t id;
    std::vector<int> segs;
    bool poison = false, answered = false, lost = false;
  };
  struct PRead {
    uint8_t id;
    std::vector<uint64_t> lines;
    std::vector<int> must;
  };

  unsigned pick(unsigned n) { return static_cast<unsigned>(rng_() % n); }

  bool open_segments() const { return !open_.empty(); }

  bool waiting_b() const {
    for (const PBurst& b : bursts_)
      if (!b.answered && !b.lost) return true;
    return false;
  }

  // beat lines and lanes, INCR / WRAP / FIXED on a 64-byte bus
  static std::vector<std::pair<uint64_t, Mask>> beats(uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    std::vector<std::pair<uint64_t, Mask>> out;
    const uint64_t bytes = 1ull << size, total = bytes * (len + 1), lower = addr / total * total;
    for (unsigned i = 0; i <= len; i++) {
      uint64_t a = addr;
      if (burst != kBurstFixed && i > 0) {
        a = (addr & ~(bytes - 1)) + i * bytes;
        if (burst == kBurstWrap && a >= lower + total) a -= total;
      }
      Mask lanes = 0;
      for (uint64_t b = a; b < (a & ~(bytes - 1)) + bytes; b++) lanes |= 1ull << (b & 63);
      out.push_back({a >> 6, lanes});
    }
    return out;
  }

  void new_burst() {
    const uint8_t id = static_cast<uint8_t>(pick(6));
    uint64_t addr = (0x40 + pick(12)) << 6;
    unsigned len = 0, size = 6, burst = kBurstIncr;
    switch (pick(5)) {
      case 0: len = pick(4); break;
      case 1: addr += pick(64); len = pick(3); break;
      case 2: size = 3; addr += 8 * pick(8); len = pick(8); break;
      case 3: size = 5; addr += 32; len = 3; burst = kBurstWrap; break;
      default: len = pick(3); burst = kBurstFixed; break;
    }
    uint8_t user = 0;
    if (pick(4) == 0) user |= 1u << kUserRelaxed;
    if (pick(3) == 0) user |= (1u << kUserStash) | ((pick(64) & 63) << kUserCoreLsb);
    t_.model.aw(Addr{id, addr, static_cast<uint8_t>(len), static_cast<uint8_t>(size), static_cast<uint8_t>(burst),
                     user});

    PBurst pb{id, {}, false, false, false};
    const auto list = beats(addr, len, size, burst);
    for (size_t i = 0; i < list.size(); i++) {
      const auto [laddr, lanes] = list[i];
      if (pb.segs.empty() || segs_[pb.segs.back()].laddr != laddr) {
        PSeg s;
        s.id = id;
        s.laddr = laddr;
        s.relaxed = (user >> kUserRelaxed) & 1;
        s.target = t_.model.stash_target(laddr, user);
        pb.segs.push_back(static_cast<int>(segs_.size()));
        open_.push_back(static_cast<int>(segs_.size()));
        segs_.push_back(s);
      }
      Line data;
      for (auto& byte : data) byte = static_cast<uint8_t>(rng_());
      Mask strb = lanes;
      if (pick(3) == 0) strb &= rng_();
      const bool poison = pick(40) == 0;
      PSeg& s = segs_[pb.segs.back()];
      for (unsigned j = 0; j < kLineBytes; j++)
        if ((strb >> j) & 1) s.data[j] = data[j];
      s.strb |= strb;
      s.poison |= poison;
      pb.poison |= poison;
      t_.model.w(WBeat{data, strb, poison, i + 1 == list.size()});
    }
    bursts_.push_back(pb);
    issued_++;
  }

  bool eligible(int index) const {
    const PSeg& s = segs_[index];
    if (s.posted || s.lost) return false;
    for (int k : open_) {
      if (k >= index) break;
      const PSeg& o = segs_[k];
      if (o.laddr == s.laddr) return false;
      if (o.id == s.id && !s.relaxed) return false;
    }
    return true;
  }

  void post_one() {
    std::vector<int> ready;
    for (int i : open_)
      if (eligible(i)) ready.push_back(i);
    int index = -1;
    if (fault_ == 1 && !fault_done_) {
      for (int i : open_) {
        const PSeg& s = segs_[i];
        if (s.relaxed || eligible(i)) continue;
        bool line_free = true;
        for (int k : open_)
          if (k < i && segs_[k].laddr == s.laddr) line_free = false;
        if (line_free) {
          index = i;
          break;
        }
      }
      if (index >= 0) fault_done_ = true;
    }
    if (index < 0) {
      if (ready.empty()) return;
      index = ready[pick(static_cast<unsigned>(ready.size()))];
    }
    PSeg& s = segs_[index];
    const HomeLine old = t_.home.get(s.laddr);
    WdMsg msg;
    msg.laddr = s.laddr;
    const bool whole = s.strb == kFullMask || pick(2) == 0;
    if (whole) {
      msg.data = old.data;
      for (unsigned j = 0; j < kLineBytes; j++)
        if ((s.strb >> j) & 1) msg.data[j] = s.data[j];
      msg.be = kFullMask;
      msg.poison = s.poison || (s.strb != kFullMask && old.poison);
      if (s.target && !msg.poison) {
        msg.op = WdOp::wr_stash;
        msg.core = *s.target;
      }
    } else {
      for (auto& byte : msg.data) byte = static_cast<uint8_t>(rng_());
      for (unsigned j = 0; j < kLineBytes; j++)
        if ((s.strb >> j) & 1) msg.data[j] = s.data[j];
      msg.be = s.strb;
      msg.poison = s.poison;
    }
    if (fault_ == 2 && !fault_done_ && s.strb) {
      unsigned j = 0;
      while (!((s.strb >> j) & 1)) j++;
      msg.data[j] ^= 0x10;
      fault_done_ = true;
    }
    if (fault_ == 4 && !fault_done_ && msg.op == WdOp::wr_stash) {
      msg.core ^= 1;
      fault_done_ = true;
    }
    if (fault_ == 5 && !fault_done_ && s.poison) {
      msg.poison = false;
      fault_done_ = true;
    }
    bool skip = fault_ == 7 && !fault_done_ && s.strb == kFullMask;
    if (skip) fault_done_ = true;
    if (!skip) {
      t_.model.hp_write(msg, old);
      t_.home.write(s.laddr, msg.data, msg.be, msg.op == WdOp::wr_stash || msg.be == kFullMask, msg.poison);
      if (fault_ == 8 && !fault_done_) {
        t_.model.hp_write(msg, t_.home.get(s.laddr));
        fault_done_ = true;
      }
    }
    s.posted = true;
    s.post_cycle = t_.cycle;
    open_.erase(std::find(open_.begin(), open_.end(), index));
  }

  void answer_b() {
    std::map<uint8_t, int> front;
    for (int i = 0; i < static_cast<int>(bursts_.size()); i++) {
      const PBurst& b = bursts_[i];
      if (!b.answered && !b.lost && !front.count(b.id)) front[b.id] = i;
    }
    for (const auto& [id, index] : front) {
      PBurst& b = bursts_[index];
      unsigned waiting = 0;
      for (int seg : b.segs)
        if (!segs_[seg].posted || segs_[seg].post_cycle >= t_.cycle) waiting++;
      const bool early = fault_ == 3 && !fault_done_ && waiting == 1 && b.segs.size() > 1;
      if (waiting && !early) continue;
      if (early) fault_done_ = true;
      b.answered = true;
      t_.model.b(id, b.poison ? kRespSlverr : kRespOkay);
      return;
    }
  }

  void new_read() {
    PRead read;
    read.id = static_cast<uint8_t>(pick(6));
    const uint64_t laddr = 0x40 + pick(12);
    const unsigned len = pick(3);
    for (unsigned i = 0; i <= len; i++) read.lines.push_back(laddr + i);
    for (int i = 0; i < static_cast<int>(segs_.size()); i++)
      for (uint64_t line : read.lines)
        if (segs_[i].id == read.id && segs_[i].laddr == line && !segs_[i].lost) read.must.push_back(i);
    t_.model.ar(Addr{read.id, laddr << 6, static_cast<uint8_t>(len), 6, kBurstIncr, 0});
    reads_.push_back(read);
  }

  void serve_read() {
    if (reads_.empty()) return;
    const PRead& read = reads_.front();
    bool early = false;
    for (int must : read.must)
      if (!segs_[must].posted) early = true;
    if (early && !(fault_ == 6 && !fault_done_)) return;
    if (early) fault_done_ = true;
    for (size_t i = 0; i < read.lines.size(); i++) {
      const HomeLine line = t_.home.get(read.lines[i]);
      t_.model.home_read(read.lines[i], line);
      t_.model.r(RBeat{read.id, line.data, line.poison ? kRespSlverr : kRespOkay, i + 1 == read.lines.size()});
    }
    reads_.pop_front();
  }

  void external() {
    const uint64_t laddr = 0x40 + pick(12);
    for (int i : open_)
      if (segs_[i].laddr == laddr) return;
    Line data;
    for (auto& byte : data) byte = static_cast<uint8_t>(rng_());
    t_.external(laddr, data, pick(2) ? kFullMask : rng_(), pick(8) == 0);
  }

  void reset() {
    reset_done_ = true;
    t_.model.reset_assert();
    for (int i : open_) segs_[i].lost = true;
    open_.clear();
    for (PBurst& b : bursts_)
      if (!b.answered) b.lost = true;
    reads_.clear();
    t_.tick();
    t_.model.reset_release();
    t_.model.set_window(1, Window{true, 12, 0x40, 0x47});
  }

  Bench t_;
  std::mt19937_64 rng_;
  int fault_;
  bool fault_done_ = false, reset_done_ = false;
  int issued_ = 0;
  uint64_t cycles_ = 0;
  std::vector<PSeg> segs_;
  std::vector<PBurst> bursts_;
  std::vector<int> open_;
  std::deque<PRead> reads_;
};

void random_tests() {
  static const char* const faults[] = {"",
                                       "strict line out of order",
                                       "corrupted byte",
                                       "B before its last line posts",
                                       "wrong stash core",
                                       "poison dropped",
                                       "read ahead of its ID's write",
                                       "line never posted",
                                       "line posted twice"};
  for (uint64_t seed = 1; seed <= 4; seed++) {
    Sim clean(seed, 0);
    const uint64_t errors = clean.run(3000);
    const std::string name = "random legal traffic, seed " + std::to_string(seed);
    expect(name.c_str(), errors == 0);
    if (errors)
      for (size_t i = 0; i < clean.model().errors().size() && i < 10; i++)
        std::printf("  %s\n", clean.model().errors()[i].c_str());
  }
  for (int fault = 1; fault <= 8; fault++) {
    Sim faulty(100 + fault, fault);
    const std::string name = std::string("random traffic with ") + faults[fault] + " is caught";
    expect(name.c_str(), faulty.run(600) > 0);
  }
}

}  // namespace

int main() {
  write_tests();
  order_tests();
  poison_tests();
  stash_tests();
  b_tests();
  read_tests();
  memory_tests();
  reset_tests();
  random_tests();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
