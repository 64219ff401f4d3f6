#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kForever = 1ull << 40;
constexpr uint64_t kStall = 20000;
constexpr uint32_t kIrqPerr = 1u << 0;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

bool same_bytes(const Line& a, const Line& b, uint64_t mask) {
  for (int i = 0; i < kLineBytes; i++) {
    if ((mask >> i & 1) && a[i] != b[i]) return false;
  }
  return true;
}

// steps until every burst has its B and every read its R. A gap of kStall cycles with neither
// ends the test with the count of what is still owed, because the end-of-test checks would
// only repeat it.
void wait_replies(Env& env, uint64_t limit) {
  uint64_t start = env.cycle();
  uint64_t last = env.cycle();
  uint64_t b_seen = env.axi.b_seen();
  uint64_t r_seen = env.axi.r_beats();
  auto done = [&] { return env.axi.idle() && env.home.quiet() && env.agents.pending() == 0; };
  while (!done()) {
    if (env.axi.b_seen() != b_seen || env.axi.r_beats() != r_seen) {
      b_seen = env.axi.b_seen();
      r_seen = env.axi.r_beats();
      last = env.cycle();
    }
    if (env.cycle() - last >= kStall) {
      env.log.error(env.cycle(), "watchdog", "no B or R for %llu cycles: %llu bursts without B, %llu reads without R; %s; %s",
                    ull(kStall), ull(env.axi.writes_open()), ull(env.axi.reads_open()),
                    env.axi.pending_summary().c_str(), env.home.pending_summary().c_str());
      throw WatchdogExpired();
    }
    if (env.cycle() - start >= limit) {
      env.log.error(env.cycle(), "watchdog", "B and R not all returned after %llu cycles; %s; %s", ull(limit),
                    env.axi.pending_summary().c_str(), env.home.pending_summary().c_str());
      throw WatchdogExpired();
    }
    env.step();
  }
}

// R beats of one read line, by the line's address
struct ReadLog {
  ReadLog(Env& env, int id) {
    env.axi.r_hooks.push_back([this, id](uint64_t cycle, const REvent& beat) {
      if (beat.id != id) return;
      beats.push_back(beat.data);
      cycles.push_back(cycle);
    });
  }
  std::vector<Line> beats;
  std::vector<uint64_t> cycles;
};

// a read copies line X from the buffer while a second write of X waits behind it, and slots
// run out behind that second write
TB_TEST(t_repair_pinned_slot, 200000) {
  start(env);
  HomeConfig& home = env.home.config();
  home.grant_latency = 10;
  home.read_latency = 10;
  AxiMaster& axi = env.axi;
  const uint64_t x = 0xA10000;
  const uint64_t y = 0xA18000;
  const uint64_t others = 0xA20000;

  uint64_t x_granted = 0;
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (line == x && !x_granted) x_granted = cycle;
  });
  ReadLog x_reads(env, 2);
  uint64_t beats = 0;
  axi.w_hooks.push_back([&](uint64_t, const WriteBurst& burst, size_t) { beats += burst.aw.addr == addr_of(others); });

  home.wd_hold.push_back({env.cycle() + 1, 400});
  WriteBurst first = axi.make_lines(3, x, 1, 0, env.rng);
  const Line first_data = first.beats[0].data;
  axi.write(std::move(first));
  env.step(40);
  axi.write(axi.make_lines(4, x, 1, 0, env.rng));
  axi.write(axi.make_lines(4, others, 128, 0, env.rng));
  if (!env.run_until([&] { return axi.queued_writes() == 0; }, 1000, "AW of the 128-line burst")) return;
  env.step(250);
  note(env, "%llu W beats of the 128-line burst taken before the read of line 0x%llx", ull(beats), ull(y));
  axi.read(read_of(1, addr_of(y), 0));
  env.step(10);
  expect(env, x_granted > 0, "first write of line 0x%llx not granted before the read", ull(x));
  axi.read(read_of(2, addr_of(x), 0));

  wait_replies(env, 150000);
  settle(env, 50000);
  expect(env, env.home.stats().writes == 130, "%llu lines posted, 130 expected", ull(env.home.stats().writes));
  expect(env, x_reads.beats.size() == 1 && x_reads.beats[0] == first_data,
         "%zu R beats for line 0x%llx, data %s the first write's", x_reads.beats.size(), ull(x),
         !x_reads.beats.empty() && x_reads.beats[0] == first_data ? "equal to" : "other than");
  note(env, "R of line 0x%llx at cycle %llu", ull(x), ull(x_reads.cycles.empty() ? 0 : x_reads.cycles[0]));
}

// the device takes R only after the B of the writes it issued before the read (or of every
// write it issued), while a read copies a line whose second write waits
void r_after_b(Env& env, RGate gate) {
  start(env);
  HomeConfig& home = env.home.config();
  home.grant_latency = 10;
  home.read_latency = 10;
  AxiMaster& axi = env.axi;
  axi.config().r_gate = gate;
  ReadLog reads(env, 7);
  const uint64_t x = 0xA40000;
  const uint64_t others = 0xA48000;

  home.wd_hold.push_back({env.cycle() + 1, 400});
  WriteBurst first = axi.make_lines(1, x, 1, 0, env.rng);
  const Line first_data = first.beats[0].data;
  axi.write(std::move(first));
  env.step(60);
  axi.write(axi.make_lines(3, x, 1, 0, env.rng));
  env.step(10);
  axi.read(read_of(7, addr_of(others), 1));
  axi.read(read_of(7, addr_of(others + 8), 1));
  env.step(20);
  axi.read(read_of(7, addr_of(x), 3));

  wait_replies(env, 150000);
  settle(env, 50000);
  expect(env, env.home.stats().writes == 2, "%llu lines posted, 2 expected", ull(env.home.stats().writes));
  expect(env, reads.beats.size() == 8, "%zu R beats on ID 7, 8 expected", reads.beats.size());
  if (reads.beats.size() == 8) {
    expect(env, reads.beats[4] == first_data, "R of line 0x%llx differs from the first write, which it copies",
           ull(x));
  }
  note(env, "every B and R returned, last R at cycle %llu", ull(reads.cycles.empty() ? 0 : reads.cycles.back()));
}

TB_TEST(t_repair_r_after_b, 200000) { r_after_b(env, RGate::earlier_writes); }

TB_TEST(t_repair_r_after_all_b, 200000) { r_after_b(env, RGate::all_writes); }

// a covered line whose holes show after its first loss, taken back by an agent a few cycles
// after each of its first three grants; second_delay moves the agent after the second grant
// and late_grant delays the home's grants after the second loss
void third_loss(Env& env, int second_delay, int late_grant) {
  start(env);
  HomeConfig& home = env.home.config();
  home.grant_latency = 10;
  home.read_latency = 10;
  const uint64_t line = 0xA60000;
  const uint64_t holes = 0x00ff00ff00ff00ffull;

  int grants = 0;
  int losses = 0;
  uint64_t second_grant = 0;
  uint64_t beat_cycle = 0;
  uint64_t upgrade_after_loss = 0;
  std::vector<int> requests;
  std::vector<int> answers;
  std::vector<WdEvent> posts;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line != line || event.op == kReqRdOnce) return;
    requests.push_back(event.op);
    // an OWN_D taken while the home still counts the bridge as owner is an upgrade
    bool upgrade = event.op == kReqOwnD && env.home.bridge_owns(line);
    if (upgrade && losses > 0 && !upgrade_after_loss) upgrade_after_loss = cycle;
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t granted, int, int) {
    if (granted != line) return;
    grants++;
    if (grants == 2) second_grant = cycle;
    if (grants > 3) return;
    Line data;
    env.rng.fill(data);
    int delay = grants == 2 ? second_delay : 2;
    env.agents.own_at(6, line, ~holes, data, cycle + delay);
  });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t answered, int op) {
    if (answered != line) return;
    answers.push_back(op);
    if (op == kSrInv || op == kSrInvData) losses++;
    if (losses == 2 && late_grant) home.grant_latency = late_grant;
  });
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    if (event.line == line) posts.push_back(event);
  });
  env.axi.w_hooks.push_back([&](uint64_t cycle, const WriteBurst&, size_t) { beat_cycle = cycle; });
  env.axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return losses >= 1; };

  BoundCheck bound(env, {2});
  uint64_t loss_before = read_counter(env, kCntLoss);
  WriteBurst burst = env.axi.make_lines(2, line, 1, 0, env.rng);
  burst.beats[0].strb = holes;
  const Line device = burst.beats[0].data;
  env.axi.write(std::move(burst));
  wait_replies(env, 100000);
  env.axi.w_gate = nullptr;
  env.step(4);
  uint64_t loss_count = read_counter(env, kCntLoss) - loss_before;
  settle(env, 50000);
  bound.check();

  std::string sequence;
  for (int op : requests) sequence += std::string(sequence.empty() ? "" : " ") + req_name(op);
  expect(env, beat_cycle && (!second_grant || beat_cycle < second_grant),
         "W beat at cycle %llu, second grant at cycle %llu; the beat must fall between the first two grants",
         ull(beat_cycle), ull(second_grant));
  expect(env, !upgrade_after_loss, "upgrade OWN_D taken at cycle %llu after a loss", ull(upgrade_after_loss));
  expect(env, losses <= 2, "line lost ownership %d times (requests %s), at most 2 allowed", losses, sequence.c_str());
  expect(env, loss_count == static_cast<uint64_t>(losses), "LOSS counted %llu, %d INV or INV_DATA answers",
         ull(loss_count), losses);
  if (posts.size() == 1) {
    const WdEvent& post = posts[0];
    expect(env, post.op == kWdWb && post.be == holes && same_bytes(post.data, device, holes),
           "line written %s with be %016llx, WB with be %016llx expected", wd_name(post.op), ull(post.be), ull(holes));
  } else {
    expect(env, false, "line written %zu times, once expected", posts.size());
  }
  note(env, "%d losses, requests %s, W beat at cycle %llu", losses, sequence.c_str(), ull(beat_cycle));
}

TB_TEST(t_repair_third_loss, 200000) { third_loss(env, 2, 0); }

TB_TEST(t_repair_third_loss_late_snoop, 200000) { third_loss(env, 20, 0); }

TB_TEST(t_repair_third_loss_late_grant, 200000) { third_loss(env, 2, 30); }

// a GRANT, GRANT_D or RD_DATA handshaken while its request is shown and not yet taken, or in
// the cycle the request is taken, is dropped; the request's own answer follows
void early_answer(Env& env, int op, bool same_cycle) {
  start(env);
  HomeConfig& home = env.home.config();
  home.grant_latency = 10;
  home.read_latency = 10;
  const uint64_t line = 0xA80000;
  const uint64_t decoy = 0xA88000;
  const int id = 1;
  const char* name = op == kReqOwn ? "GRANT" : op == kReqOwnD ? "GRANT_D" : "RD_DATA";
  const uint32_t cause = op == kReqOwn ? 1u : op == kReqOwnD ? 2u : 4u;

  // request ready low until the early message is handshaken, or until the cycle chosen below
  home.req_hold.push_back({0, kForever});
  const size_t hold = home.req_hold.size() - 1;

  uint64_t shown = 0;
  uint64_t injected = 0;
  int tag = -1;
  uint64_t taken = 0;
  env.tickers.push_back([&](uint64_t cycle) {
    const Ports& pins = env.ports();
    if (shown || !pins.o_hp_req_valid || pins.o_hp_req_op != op || pins.o_hp_req_addr != line) return;
    shown = cycle - 1;
    tag = pins.o_hp_req_tag;
    if (same_cycle) {
      // the request is taken in this cycle, and the stray message is shown in it too
      home.req_hold[hold].cycles = cycle - home.req_hold[hold].start;
      injected = cycle;
      env.home.inject(op, tag, decoy, true);
    }
  });
  env.tickers.push_back([&](uint64_t cycle) {
    if (same_cycle || !shown || injected) return;
    injected = cycle;
    env.home.inject(op, tag, decoy, true);
  });

  // the pins of the injection cycle, seen in the cycle after
  bool stray_taken = false;
  env.tickers.push_back([&](uint64_t cycle) {
    if (!injected || cycle != injected + 1) return;
    const Ports& pins = env.ports();
    if (op == kReqOwn) {
      stray_taken = pins.i_hp_rsp_valid && pins.o_hp_rsp_ready && pins.i_hp_rsp_tag == tag;
    } else {
      stray_taken = pins.i_hp_rd_valid && pins.o_hp_rd_ready && pins.i_hp_rd_tag == tag;
    }
  });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line == line && event.op == op && !taken) taken = cycle;
  });
  uint64_t answered = 0;
  if (op != kReqRdOnce) {
    env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t granted, int, int) {
      if (granted == line && !answered) answered = cycle;
    });
  } else {
    env.home.read_data_hooks.push_back([&](uint64_t cycle, uint64_t read, int) {
      if (read == line && !answered) answered = cycle;
    });
  }
  ReadLog reads(env, id);
  std::vector<WdEvent> posts;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    if (event.line == line) posts.push_back(event);
  });

  env.step(190);
  uint64_t perr_before = read_counter(env, kCntPerr);
  Line device{};
  uint64_t strb = kFullMask;
  if (op == kReqRdOnce) {
    env.axi.read(read_of(id, addr_of(line), 0));
  } else {
    WriteBurst burst = op == kReqOwn ? env.axi.make_lines(id, line, 1, 0, env.rng)
                                     : env.axi.make_write(id, addr_of(line) + 16, 0, 4, kBurstIncr, 0, env.rng);
    device = burst.beats[0].data;
    strb = burst.beats[0].strb;
    env.axi.write(std::move(burst));
  }
  if (!env.run_until([&] { return injected && env.cycle() > injected + 1; }, 2000, "request shown")) return;
  env.step(4);

  expect(env, stray_taken, "the stray %s was not handshaken in cycle %llu", name, ull(injected));

  // the stray's effects, before the request's own answer can come
  uint32_t perr = env.apb_read(kRegPerrStatus);
  uint32_t irq = env.apb_read(kRegIrqStatus);
  uint64_t perr_count = read_counter(env, kCntPerr) - perr_before;
  expect(env, (perr & 0x7) == cause && (perr >> 8 & 0x7f) == static_cast<uint32_t>(tag),
         "%s for tag %d handshaken at cycle %llu, request shown at %llu and taken at %llu: PERR_STATUS 0x%04x, "
         "expected 0x%04x", name, tag, ull(injected), ull(shown), ull(taken), perr, cause | tag << 8);
  expect(env, irq & kIrqPerr, "IRQ_STATUS 0x%02x after the dropped %s, PERR expected", irq, name);
  expect(env, perr_count == 1, "PERR counted %llu after the dropped %s, 1 expected", ull(perr_count), name);

  HoldOff& held = home.req_hold[hold];
  held.cycles = std::min(held.cycles, env.cycle() + 1 - held.start);
  wait_replies(env, 50000);
  env.step(4);
  uint64_t perr_total = read_counter(env, kCntPerr) - perr_before;
  settle(env, 50000);

  expect(env, perr_total == 1, "PERR counted %llu in all, only the stray %s expected", ull(perr_total), name);
  expect(env, taken && answered > taken, "request taken at cycle %llu, its own answer at %llu", ull(taken),
         ull(answered));
  expect(env, same_cycle ? taken == injected : taken > injected, "stray %s at cycle %llu, request taken at %llu", name,
         ull(injected), ull(taken));
  if (op == kReqRdOnce) {
    const Line& memory = env.home.memory(line);
    bool ok = reads.beats.size() == 1 && reads.beats[0] == memory && reads.cycles[0] > answered;
    expect(env, ok, "%zu R beats, the first at cycle %llu with %s data; RD_DATA of the RD_ONCE at cycle %llu",
           reads.beats.size(), ull(reads.cycles.empty() ? 0 : reads.cycles[0]),
           !reads.beats.empty() && reads.beats[0] == memory ? "the home's" : "other", ull(answered));
  } else {
    bool ok = posts.size() == 1 && !posts[0].poison && same_bytes(posts[0].data, device, strb);
    expect(env, ok, "%zu writes of the line, poison %d", posts.size(), posts.empty() ? -1 : posts[0].poison);
  }
  note(env, "%s for tag %d at cycle %llu, request shown at %llu and taken at %llu, its answer at %llu", name, tag,
       ull(injected), ull(shown), ull(taken), ull(answered));
}

TB_TEST(t_repair_early_rd_data, 100000) { early_answer(env, kReqRdOnce, false); }

TB_TEST(t_repair_same_cycle_rd_data, 100000) { early_answer(env, kReqRdOnce, true); }

TB_TEST(t_repair_early_grant, 100000) { early_answer(env, kReqOwn, false); }

TB_TEST(t_repair_same_cycle_grant, 100000) { early_answer(env, kReqOwn, true); }

TB_TEST(t_repair_early_grant_d, 100000) { early_answer(env, kReqOwnD, false); }

TB_TEST(t_repair_same_cycle_grant_d, 100000) { early_answer(env, kReqOwnD, true); }

// what line X of one round of a cut-through sweep met
struct CutRound {
  std::string label;
  uint64_t release = 0;
  uint64_t before = 0;
  uint64_t x = 0;
  std::vector<uint64_t> inbound;
};

const CutCheck::Result* result_of(const CutCheck& cut, uint64_t line) {
  const auto& results = cut.results();
  for (auto it = results.rbegin(); it != results.rend(); ++it) {
    if (it->line == line) return &*it;
  }
  return nullptr;
}

// inbound handshakes near X's last beat, as offsets from it
std::string near_beat(const std::vector<uint64_t>& cycles, uint64_t beat) {
  std::string text;
  for (uint64_t cycle : cycles) {
    if (cycle + 8 < beat || cycle > beat + 8) continue;
    char item[16];
    snprintf(item, sizeof(item), "%s%+d", text.empty() ? "" : " ", static_cast<int>(cycle - beat));
    text += item;
  }
  return text.empty() ? "none" : text;
}

// keeps a round and, with --verbose, prints what X met in it
void add_round(Env& env, const CutCheck& cut, std::vector<CutRound>& rounds, CutRound round) {
  const CutCheck::Result* result = result_of(cut, round.x);
  if (env.options().verbose && result) {
    printf("  %s: release %llu, segment before X %llu, X beat %llu shown %llu, inbound %s: %s\n", round.label.c_str(),
           ull(round.release), ull(round.before), ull(result->beat), ull(result->shown),
           near_beat(round.inbound, result->beat).c_str(), result->qualified ? "qualified" : result->missed.c_str());
  }
  rounds.push_back(std::move(round));
}

// checks that enough rounds had X qualify, names every late round and sums up the sweep
void cut_summary(Env& env, CutCheck& cut, const std::vector<CutRound>& rounds, size_t least, const char* before) {
  cut.finish();
  size_t qualified = 0;
  size_t late = 0;
  size_t pressed = 0;
  std::map<std::string, int> missed;
  for (const CutRound& round : rounds) {
    const CutCheck::Result* result = result_of(cut, round.x);
    if (!result) {
      env.log.error(env.cycle(), "test", "round with %s: line X never took its last W beat", round.label.c_str());
      continue;
    }
    const CutCheck::Result& x = *result;
    if (!x.qualified) {
      missed[x.missed.substr(0, x.missed.find(" in cycle"))]++;
      continue;
    }
    qualified++;
    auto at = [&](uint64_t cycle) { return std::count(round.inbound.begin(), round.inbound.end(), cycle) > 0; };
    pressed += at(x.beat + 1) && at(x.beat + 2);
    if (x.shown && x.shown <= x.beat + CutCheck::kBound) continue;
    late++;
    env.log.error(x.posted, "test",
                  "%s, W released in cycle %llu: %s last beat in cycle %llu, X's last beat in cycle %llu, "
                  "inbound handshakes at X%s, WR_STASH shown in cycle %llu, %llu cycles after X's beat (bound 4)",
                  round.label.c_str(), ull(round.release), before, ull(round.before), ull(x.beat),
                  near_beat(round.inbound, x.beat).c_str(), ull(x.shown), ull(x.shown - x.beat));
  }
  std::string reasons;
  for (const auto& [reason, count] : missed) reasons += "; " + std::to_string(count) + " " + reason;
  expect(env, qualified >= least, "line X met the cut-through conditions in %zu of %zu rounds, at least %zu needed",
         qualified, rounds.size(), least);
  note(env, "X met the conditions in %zu of %zu rounds (at least %zu needed), %zu of them with inbound handshakes in both "
       "cycles after its last beat, %zu late; lines checked %llu, in time %llu%s",
       qualified, rounds.size(), least, pressed, late, ull(cut.qualified()), ull(cut.in_time()), reasons.c_str());
}

// 25 partial one-beat segments, paced at the buffer, then a whole stashed line X whose
// ownership is held; the RD_DATA of 8 read lines land around X's last beat as the read's AR
// moves against the release of W from round to round
TB_TEST(t_repair_cut_paced, 400000) {
  start(env);
  HomeConfig& home = env.home.config();
  home.grant_latency = 70;
  const int user = 1 << kAwuserStash | 9 << kAwuserCoreLsb;
  const int partials = 25;
  const std::vector<int> read_offsets = {-16, -14, -12, -10, -8, -6, -4};
  const int first_latency = 24;
  const int last_latency = 40;
  const size_t least = 40;
  CutCheck cut(env);

  uint64_t x = 0;
  uint64_t reads = 0;
  uint64_t x_requested = 0;
  uint64_t release = kForever;
  uint64_t read_at = kForever;
  uint64_t last_partial = 0;
  std::vector<uint64_t> inbound;
  env.axi.w_gate = [&](uint64_t cycle, const WriteBurst&, size_t) { return cycle >= release; };
  env.axi.w_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst, size_t) {
    if (burst.aw.size == 5) last_partial = cycle;
  });
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.line == x && event.op == kReqOwn && !x_requested) x_requested = cycle;
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t, int, int) { inbound.push_back(cycle); });
  env.home.read_data_hooks.push_back([&](uint64_t cycle, uint64_t, int) { inbound.push_back(cycle); });
  env.tickers.push_back([&](uint64_t cycle) {
    if (cycle == read_at) env.axi.read(read_of(20, addr_of(reads), 7));
  });

  std::vector<CutRound> rounds;
  for (int offset : read_offsets) {
    for (int latency = first_latency; latency <= last_latency; latency++) {
      const uint64_t base = 0xAC0000 + 0x100 * static_cast<uint64_t>(rounds.size());
      x = base + 0x40;
      reads = base + 0x80;
      x_requested = 0;
      release = read_at = kForever;
      inbound.clear();
      home.read_latency = latency;
      for (int k = 0; k < partials; k++) {
        uint64_t addr = addr_of(base + k) + 32 * (k % 2);
        env.axi.write(env.axi.make_write(2 + k % 12, addr, 0, 5, kBurstIncr, 0, env.rng));
      }
      env.axi.write(env.axi.make_lines(1, x, 1, user, env.rng));
      if (!env.run_until([&] { return x_requested != 0; }, 2000, "OWN of line X")) return;

      // W opens 5 cycles after X's grant is due
      release = x_requested + home.grant_latency + 5;
      read_at = release + offset;
      if (!env.drain(20000)) return;

      char label[64];
      snprintf(label, sizeof(label), "AR at W release %+d, read latency %d", offset, latency);
      add_round(env, cut, rounds, {label, release, last_partial, x, inbound});
    }
  }
  env.axi.w_gate = nullptr;
  settle(env, 50000);
  cut_summary(env, cut, rounds, least, "the last partial segment's");
}

// a partial segment whose last beat meets an RD_DATA, then X's last beat in the next cycle and
// two more RD_DATA right after it; the release of W moves around the RD_DATA from round to round
TB_TEST(t_repair_cut_blocked, 400000) {
  start(env);
  HomeConfig& home = env.home.config();
  home.grant_latency = 70;
  home.read_latency = 30;
  const int user = 1 << kAwuserStash | 12 << kAwuserCoreLsb;
  const int first_offset = -6;
  const int last_offset = 6;
  const size_t least = 10;
  CutCheck cut(env);

  uint64_t x = 0;
  uint64_t reads = 0;
  uint64_t x_granted = 0;
  uint64_t read_due = 0;
  uint64_t release = kForever;
  uint64_t before = 0;
  int offset = 0;
  std::vector<uint64_t> inbound;
  std::vector<std::pair<uint64_t, ArEvent>> scheduled;
  env.axi.w_gate = [&](uint64_t cycle, const WriteBurst&, size_t) { return cycle >= release; };
  env.axi.w_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst, size_t) {
    if (burst.aw.id == 2) before = cycle;
  });
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    inbound.push_back(cycle);
    if (line == x && !x_granted) x_granted = cycle;
  });
  env.home.read_data_hooks.push_back([&](uint64_t cycle, uint64_t, int) { inbound.push_back(cycle); });
  // the first RD_DATA is due a read latency after the first RD_ONCE, and W opens around it
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op != kReqRdOnce || read_due) return;
    read_due = cycle + home.read_latency;
    release = read_due + offset;
  });
  env.tickers.push_back([&](uint64_t cycle) {
    for (const auto& [at, ar] : scheduled) {
      if (at == cycle) env.axi.read(ar);
    }
  });

  std::vector<CutRound> rounds;
  for (int shape = 0; shape < 2; shape++) {
    for (offset = first_offset; offset <= last_offset; offset++) {
      const uint64_t base = 0xAE0000 + 0x100 * static_cast<uint64_t>(rounds.size());
      x = base + 1;
      reads = base + 0x10;
      x_granted = 0;
      read_due = 0;
      release = kForever;
      inbound.clear();
      scheduled.clear();

      // P, the segment before X: one beat of 32 bytes, or three of 16 bytes
      if (shape == 0) {
        env.axi.write(env.axi.make_write(2, addr_of(base), 0, 5, kBurstIncr, 0, env.rng));
      } else {
        env.axi.write(env.axi.make_write(2, addr_of(base), 2, 4, kBurstIncr, 0, env.rng));
      }
      env.axi.write(env.axi.make_lines(1, x, 1, user, env.rng));
      if (!env.run_until([&] { return x_granted != 0; }, 2000, "GRANT of line X")) return;

      // a one-line read, then a two-line read two cycles later, so the RD_DATA come at d, d+2 and d+3
      scheduled.push_back({env.cycle(), read_of(20, addr_of(reads), 0)});
      scheduled.push_back({env.cycle() + 2, read_of(20, addr_of(reads + 1), 1)});
      if (!env.drain(20000)) return;

      char label[80];
      snprintf(label, sizeof(label), "P of %s, W released at the first RD_DATA %+d",
               shape ? "three 16-byte beats" : "one 32-byte beat", offset);
      add_round(env, cut, rounds, {label, release, before, x, inbound});
    }
  }
  env.axi.w_gate = nullptr;
  settle(env, 50000);
  cut_summary(env, cut, rounds, least, "P's");
}

}  // namespace

}  // namespace tb
