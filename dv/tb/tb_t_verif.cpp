#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <numeric>
#include <set>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kForever = 1ull << 40;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// a wait that failed has logged its reason; later steps would only wait out their own limits
void must(bool reached) {
  if (!reached) throw WatchdogExpired();
}

// write data held off from the next cycle until release()
class WdHold {
 public:
  explicit WdHold(Env& env) : env_(env), start_(env.cycle() + 1) {
    env.home.config().wd_hold.push_back({start_, kForever});
    index_ = env.home.config().wd_hold.size() - 1;
  }
  void release() { release_at(env_.cycle() + 1); }
  // write data is accepted again from this cycle on
  void release_at(uint64_t cycle) {
    HoldOff& hold = env_.home.config().wd_hold[index_];
    hold.cycles = std::min(hold.cycles, cycle - start_);
  }

 private:
  Env& env_;
  uint64_t start_;
  size_t index_;
};

// trackers that have sent OWN or OWN_D and whose line has not posted since
class TrackerCensus {
 public:
  explicit TrackerCensus(Env& env) : state_(std::make_shared<State>()) {
    std::shared_ptr<State> state = state_;
    env.home.request_hooks.push_back([state](uint64_t, const ReqEvent& event) {
      if (event.op == kReqRdOnce) return;
      state->busy.insert(event.tag);
      state->most = std::max(state->most, state->busy.size());
    });
    env.home.post_hooks.push_back([state](uint64_t, const WdEvent& event, uint64_t) { state->busy.erase(event.tag); });
    env.reset_hooks.push_back([state](uint64_t) { state->busy.clear(); });
  }
  size_t busy() const { return state_->busy.size(); }
  size_t most() const { return state_->most; }

 private:
  struct State {
    std::set<int> busy;
    size_t most = 0;
  };
  std::shared_ptr<State> state_;
};

// every tracker allocated at once behind held write data, then the whole wave written
void tracker_wave(Env& env, const TrackerCensus& census, uint64_t base, int first_id) {
  WdHold hold(env);
  const int bursts = (kNumTrackers + 16) / 8;
  for (int k = 0; k < bursts; k++) env.axi.write(env.axi.make_lines(first_id + k % 16, base + 8 * k, 8, 0, env.rng));
  bool all = env.run_until([&] { return census.busy() >= static_cast<size_t>(kNumTrackers); }, 20000,
                           "every tracker requesting at once");
  expect(env, all, "only %zu trackers requested at once behind held write data, expected %d", census.busy(),
         kNumTrackers);
  hold.release();
  must(env.run_until([&] { return env.axi.queued_writes() == 0 && env.axi.writes_open() == 0; }, 100000,
                     "B of the tracker wave"));
}

// nothing pending at either port, and the host port active
void expect_idle(Env& env, const char* when) {
  const Ports& pins = env.ports();
  expect(env, pins.o_hp_active, "o_hp_active low outside reset %s", when);
  expect(env, !pins.o_hp_req_valid && !pins.o_hp_wd_valid && !pins.o_hp_sr_valid,
         "host port valid %s: request %d, write data %d, snoop response %d", when, pins.o_hp_req_valid,
         pins.o_hp_wd_valid, pins.o_hp_sr_valid);
  expect(env, !pins.o_bvalid && !pins.o_rvalid, "B or R valid %s", when);
  expect(env, env.axi.idle() && env.home.quiet(), "transfers still open %s: %s; %s", when,
         env.axi.pending_summary().c_str(), env.home.pending_summary().c_str());
}

}  // namespace

// reads on the writing ID served from committed lines whose write data is held, pairs of reads
// of one line, the lines posted while reads still hold their slots, then every tracker needed again
TB_TEST(t_reads_pinned, 2000000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  TrackerCensus census(env);
  std::map<uint64_t, int> home_reads;
  uint64_t rd_once = 0;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op != kReqRdOnce) return;
    rd_once++;
    home_reads[event.line]++;
  });
  std::set<uint64_t> granted;
  env.home.grant_hooks.push_back([&](uint64_t, uint64_t line, int, int) { granted.insert(line); });

  const uint64_t base = 0xC40000;
  const int lines = 24;
  uint64_t read_lines = 0;
  int pairs = 0;
  int pairs_from_buffer = 0;
  for (int round = 0; round < 4; round++) {
    const uint64_t first = base + 0x100 * round;
    const int id = 5 + round;

    // full lines committed while write data is held
    WdHold hold(env);
    for (int done = 0; done < lines;) {
      int count = std::min(rng.range(1, 4), lines - done);
      axi.write(axi.make_lines(id, first + done, count, 0, rng));
      done += count;
    }
    must(env.run_until(
        [&] {
          for (int i = 0; i < lines; i++) {
            if (!granted.count(first + i)) return false;
          }
          return true;
        },
        20000, "grants of the held lines"));
    env.step(40);

    // reads on the same ID, the first eight lines and some others read twice in a row
    axi.config().r_ready_percent = round % 2 ? 10 : 0;
    std::vector<int> order(lines);
    std::iota(order.begin(), order.end(), 0);
    for (int i = lines - 1; i > 0; i--) std::swap(order[i], order[rng.below(i + 1)]);
    std::vector<uint64_t> twice;
    for (int k = 0; k < lines; k++) {
      uint64_t line = first + order[k];
      int copies = k < 8 || rng.percent(30) ? 2 : 1;
      for (int c = 0; c < copies; c++) axi.read(read_of(id, addr_of(line), 0));
      if (copies == 2) twice.push_back(line);
      read_lines += copies;
      if (k % 6 == 5) {
        axi.read(read_of(id, addr_of(line), 7, 3));
        read_lines++;
      }
    }
    axi.read(read_of(id, addr_of(first + 10), 1));
    read_lines += 2;
    env.step(400);

    // the lines post while reads still wait for R, and new lines take the slots that reads do not hold
    hold.release();
    axi.config().r_ready_percent = 5;
    for (int k = 0; k < 16; k++) axi.write(axi.make_lines(40 + k % 4, 0xC80000 + 0x1000 * round + 8 * k, 8, 0, rng));
    must(env.run_until([&] { return axi.queued_writes() == 0 && axi.writes_open() == 0; }, 200000,
                       "writes behind the held reads"));
    axi.config().r_ready_percent = 100;
    must(env.drain(100000));
    for (uint64_t line : twice) {
      pairs++;
      if (!home_reads.count(line)) pairs_from_buffer++;
    }

    // a tracker still held for a read would keep the next write of its line waiting
    for (int k = 0; k < lines; k += 8) axi.write(axi.make_lines(50 + round, first + k, 8, 0, rng));
    must(env.run_until([&] { return axi.queued_writes() == 0 && axi.writes_open() == 0; }, 50000,
                       "second writes of the read lines"));
    axi.read(read_of(50 + round, addr_of(first), lines - 1));
    read_lines += lines;
    must(env.drain(100000));
  }

  tracker_wave(env, census, 0xCC0000, 20);
  must(env.drain(100000));
  env.step(4);
  expect_idle(env, "after the reads and the tracker wave");
  uint64_t rd_buf = read_counter(env, kCntRdBuf);
  uint64_t rd_home = read_counter(env, kCntRdHome);
  uint64_t commits = read_counter(env, kCntCommit);
  uint64_t posted = env.home.stats().writes;
  expect(env, rd_home == rd_once, "RD_HOME counts %llu, %llu RD_ONCE seen", ull(rd_home), ull(rd_once));
  expect(env, rd_buf + rd_home == read_lines, "RD_BUF %llu + RD_HOME %llu, expected %llu read lines", ull(rd_buf),
         ull(rd_home), ull(read_lines));
  expect(env, commits == posted, "COMMIT counts %llu, %llu lines posted", ull(commits), ull(posted));
  expect(env, pairs_from_buffer > 0, "no line read twice in a row was served from the buffer both times");
  settle(env);
  note(env, "%llu read lines, %llu from the buffer, %d of %d read-twice lines served from the buffer, %llu lines posted",
       ull(read_lines), ull(rd_buf), pairs_from_buffer, pairs, ull(posted));
}

// line rate over unaligned packets of 1 to 16 lines, each followed by a 16-byte descriptor
TB_TEST(t_line_rate_partial, 6000000) {
  const uint64_t lines = env.options().full ? 100000 : 3000;
  start(env);
  const int streams = 16;
  const int ring = 64;
  const uint64_t payload_base = 0x50000000;
  const uint64_t desc_base = 0x60000000;
  Rng rng(env.options().seed * 1000037 + 11);
  uint64_t queued = 0;
  uint64_t packets = 0;
  uint64_t next_line = 0;
  std::vector<int> slot(streams, 0);
  env.tickers.push_back([&](uint64_t) {
    while (queued < lines && env.axi.queued_writes() < 8) {
      int stream = static_cast<int>(rng.below(streams));
      int id = stream * 4 + 1;
      int count = rng.range(1, 16);
      int offset = rng.range(1, count == 1 ? 62 : 63);
      int end = count == 1 ? rng.range(offset + 1, 63) : rng.range(1, 63);
      WriteBurst packet =
          env.axi.make_write(id, addr_of(payload_base + next_line) + offset, count - 1, 6, kBurstIncr, 0, rng);
      packet.beats.back().strb &= (1ull << end) - 1;
      env.axi.write(std::move(packet));
      uint64_t descriptor = desc_base + static_cast<uint64_t>(stream * ring + slot[stream]);
      slot[stream] = (slot[stream] + 1) % ring;
      env.axi.write(env.axi.make_write(id, addr_of(descriptor), 0, 4, kBurstIncr, 0, rng));
      next_line += count;
      queued += count + 1;
      packets++;
    }
  });
  env.run_until([&] { return queued >= lines && env.axi.idle(); }, lines * 40 + 20000, "every packet written");
  uint64_t posted = env.home.stats().writes;
  uint64_t first = env.axi.first_aw_cycle();
  uint64_t last = env.home.stats().last_post_cycle;
  double rate = last > first ? static_cast<double>(posted) / static_cast<double>(last - first + 1) : 0;
  settle(env);
  expect(env, posted == queued, "%llu lines posted, %llu written", ull(posted), ull(queued));
  note(env, "%.3f lines/cycle over %llu lines in %llu packets with descriptors, %s", rate, ull(posted), ull(packets),
       env.options().full ? "requirement size" : "CI size, make full runs 100,000 lines");
}

// resets under traffic, with AW, W, AR, APB accesses and a snoop presented in the first cycle after each
TB_TEST(t_reset_first_access, 1500000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  axi.config().w_early = true;
  axi.config().w_valid_percent = 60;
  const uint64_t base = 0xF00000;
  const int id = 3;
  bool traffic = true;
  uint64_t next_line = 0;
  std::vector<uint64_t> recent;
  env.tickers.push_back([&](uint64_t) {
    while (traffic && axi.queued_writes() < 6) {
      int stream = 1 + static_cast<int>(rng.below(8));
      int count = rng.range(1, 6);
      if (rng.percent(30)) {
        axi.write(axi.make_write(stream, addr_of(base + next_line) + rng.below(64), count, 4, kBurstIncr, 0, rng));
      } else {
        axi.write(axi.make_lines(stream, base + next_line, count, 0, rng));
      }
      next_line += count + 1;
    }
    if (traffic && axi.queued_reads() < 2 && next_line && rng.percent(2)) {
      axi.read(read_of(9 + static_cast<int>(rng.below(4)), addr_of(base + rng.below(next_line)), rng.range(0, 3)));
    }
  });
  axi.aw_hooks.push_back([&](uint64_t, const WriteBurst& burst) {
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) recent.push_back(line);
    if (recent.size() > 512) recent.erase(recent.begin(), recent.begin() + 256);
  });
  env.reset_hooks.push_back([&](uint64_t) { axi.clear_queued(); });
  std::map<uint64_t, std::vector<int>> answers;
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int op) { answers[line].push_back(op); });

  struct Access {
    bool aw;
    bool ar;
    uint32_t apb_read;  // register read, 0 for none
    bool apb_write;
    bool snoop;
  };
  const uint32_t ctrl = kRegCtrl;
  const uint32_t commit_lo = kRegCntBase + kCntStride * kCntCommit;
  const uint32_t window_base = kRegWinBase + kWinStride * 3;
  const std::vector<Access> rounds = {
      {true, false, 0, false, false},         {false, true, 0, false, false},   {false, false, ctrl, false, false},
      {false, false, 0, true, false},         {false, false, 0, false, true},   {true, true, commit_lo, false, true},
      {true, true, kRegId, false, true},      {true, false, 0, true, true},
  };
  std::vector<uint64_t> snooped;
  uint32_t window_value = 0;
  int written = 0;
  for (size_t r = 0; r < rounds.size(); r++) {
    const Access& access = rounds[r];
    traffic = true;
    env.step(300 + rng.below(300));
    if (access.apb_read == ctrl) env.apb_write(kRegCtrl, 0);
    env.step(rng.below(40));

    // a line the bridge holds at the reset, to snoop right after it
    uint64_t held = 0;
    for (auto it = recent.rbegin(); it != recent.rend() && !held; ++it) {
      if (env.home.bridge_owns(*it)) held = *it;
    }
    expect(env, axi.writes_open() > 0, "round %zu: no write in flight when reset was asserted", r);
    traffic = false;
    axi.config().w_valid_percent = 100;
    env.reset(rng.range(1, 3));

    // accesses shown from the last reset cycle, so they meet the first cycle after reset
    const uint64_t line = base + 0x10000 + 4 * r;
    if (access.aw) {
      axi.write(axi.make_lines(id, line, 1, 0, rng));
      written++;
    }
    if (access.ar) axi.read(read_of(id, addr_of(access.aw ? line : (recent.empty() ? line : recent.back())), 0));
    uint64_t apb_cycle = 0;
    uint32_t apb_data = 0;
    bool apb_error = true;
    uint32_t apb_addr = 0;
    if (access.apb_read || access.apb_write) {
      ApbOp op;
      op.write = access.apb_write;
      op.addr = access.apb_write ? window_base : access.apb_read;
      op.data = access.apb_write ? static_cast<uint32_t>(addr_of(0x123400 + r)) : 0;
      if (access.apb_write) window_value = op.data;
      apb_addr = op.addr;
      op.done = [&](uint64_t cycle, uint32_t data, bool slverr) {
        apb_cycle = cycle;
        apb_data = data;
        apb_error = slverr;
      };
      env.apb.push(std::move(op));
    }
    uint64_t snoop_line = 0;
    if (access.snoop) {
      snoop_line = held ? held : (recent.empty() ? line + 1 : recent.back());
      uint64_t before = env.home.stats().snoops;
      env.home.snoop_spurious(snoop_line);
      expect(env, env.home.stats().snoops == before + 1, "round %zu: snoop of line 0x%llx not queued", r,
             ull(snoop_line));
      snooped.push_back(snoop_line);
    }
    env.step(1);
    const uint64_t first_cycle = env.cycle();
    env.step(1);

    axi.config().w_valid_percent = 60;
    const Ports& pins = env.ports();
    expect(env, pins.o_hp_active, "round %zu: o_hp_active low in the first cycle after reset", r);
    expect(env, !pins.o_bvalid && !pins.o_rvalid && !pins.o_hp_req_valid && !pins.o_hp_wd_valid && !pins.o_hp_sr_valid,
           "round %zu: a valid output in the first cycle after reset (b %d r %d req %d wd %d sr %d)", r, pins.o_bvalid,
           pins.o_rvalid, pins.o_hp_req_valid, pins.o_hp_wd_valid, pins.o_hp_sr_valid);
    if (access.aw) {
      expect(env, pins.i_awvalid && pins.o_awready, "round %zu: AW shown %d ready %d in the first cycle after reset", r,
             pins.i_awvalid, pins.o_awready);
      expect(env, pins.i_wvalid && !pins.o_wready,
             "round %zu: W beat shown %d ready %d in the first cycle after reset, expected shown and not taken", r,
             pins.i_wvalid, pins.o_wready);
    }
    if (access.ar) {
      expect(env, pins.i_arvalid && pins.o_arready, "round %zu: AR shown %d ready %d in the first cycle after reset", r,
             pins.i_arvalid, pins.o_arready);
    }
    if (access.apb_read || access.apb_write) {
      expect(env, pins.i_psel && pins.i_penable && pins.o_pready && apb_cycle == first_cycle,
             "round %zu: APB access to 0x%03x not completed in the first cycle after reset", r, apb_addr);
      expect(env, !apb_error, "round %zu: PSLVERR on 0x%03x in the first cycle after reset", r, apb_addr);
      if (access.apb_read) {
        uint32_t expected = access.apb_read == ctrl ? 1 : (access.apb_read == kRegId ? kIdValue : 0);
        expect(env, apb_data == expected, "round %zu: 0x%03x read 0x%08x in the first cycle after reset, expected 0x%08x",
               r, apb_addr, apb_data, expected);
      }
    }
    if (access.snoop) {
      expect(env, pins.i_hp_snp_valid && pins.o_hp_snp_ready && pins.i_hp_snp_addr == snoop_line,
             "round %zu: snoop of line 0x%llx not taken in the first cycle after reset (valid %d ready %d)", r,
             ull(snoop_line), pins.i_hp_snp_valid, pins.o_hp_snp_ready);
    }
    if (access.apb_write) {
      env.step(2);
      uint32_t value = env.apb_read(window_base);
      expect(env, value == window_value, "round %zu: WIN_BASE_LO(3) reads 0x%08x after a write of 0x%08x in the first cycle",
             r, value, window_value);
    }
  }
  traffic = false;
  settle(env, 300000);
  for (uint64_t line : snooped) {
    auto it = answers.find(line);
    bool miss = it != answers.end() && !it->second.empty() && it->second.back() == kSrMiss;
    expect(env, miss, "snoop of line 0x%llx in the first cycle after reset not answered MISS", ull(line));
  }
  note(env, "%zu resets under traffic, %d writes and %zu snoops in the first cycle after reset, %llu lines posted",
       rounds.size(), written, snooped.size(), ull(env.home.stats().writes));
}

// a read on another ID while the bridge holds the line uncommitted: snooped, then re-requested
TB_TEST(t_meet_read_other_id, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t base = 0xE40000;
  const int count = 12;
  std::set<uint64_t> open_lines;
  std::map<uint64_t, int> owns;
  std::map<uint64_t, std::vector<int>> answers;
  std::map<uint64_t, Line> old_data;
  std::map<uint64_t, Line> new_data;
  std::map<uint64_t, uint64_t> held_since;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op != kReqRdOnce) owns[event.line]++;
  });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int op) {
    answers[line].push_back(op);
    if (op == kSrInv || op == kSrInvData) open_lines.insert(line);
  });
  // W of a line goes out only once the read's snoop took the line away
  axi.w_gate = [&](uint64_t, const WriteBurst& burst, size_t) { return open_lines.count(line_of(burst.aw.addr)) > 0; };
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (line < base || line >= base + count || held_since.count(line)) return;
    held_since[line] = cycle;
    axi.read(read_of(40 + static_cast<int>(line - base) % 4, addr_of(line), 0));
  });
  std::vector<Line> seen;
  axi.r_hooks.push_back([&](uint64_t, const REvent& beat) {
    if (beat.id >= 40 && beat.id < 44) seen.push_back(beat.data);
  });

  for (int k = 0; k < count; k++) {
    uint64_t line = base + k;
    old_data[line] = env.home.memory(line);
    WriteBurst burst = axi.make_lines(1 + k % 3, line, 1, 0, env.rng);
    new_data[line] = burst.beats[0].data;
    axi.write(std::move(burst));
    wait_b(env, k + 1, 20000);
  }
  axi.w_gate = nullptr;
  settle(env);

  int losses = 0;
  for (int k = 0; k < count; k++) {
    uint64_t line = base + k;
    bool lost = !answers[line].empty() && answers[line].front() == kSrInv;
    losses += lost;
    expect(env, lost, "line 0x%llx: the other ID's read was not answered by an INV snoop", ull(line));
    expect(env, owns[line] >= 2, "line 0x%llx: %d ownership requests, expected a re-request after the loss", ull(line),
           owns[line]);
  }
  expect(env, seen.size() == static_cast<size_t>(count), "%zu R beats on the reading IDs, expected %d", seen.size(), count);
  for (size_t k = 0; k < seen.size() && k < static_cast<size_t>(count); k++) {
    uint64_t line = base + k;
    const Line& data = seen[k];
    expect(env, data == old_data[line] || data == new_data[line],
           "line 0x%llx read on another ID returned neither the old line nor the write's line", ull(line));
  }
  note(env, "%d lines snooped away by a read on another ID and written after a re-request", losses);
}

// AW and AR of one ID and one line in one cycle: the read returns the write's bytes
TB_TEST(t_meet_aw_ar_same_cycle, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t base = 0xE50000;
  const int count = 24;
  int same_cycle = 0;
  env.tickers.push_back([&](uint64_t cycle) {
    const Ports& pins = env.ports();
    if (cycle == 0 || env.in_reset()) return;
    if (pins.i_awvalid && pins.o_awready && pins.i_arvalid && pins.o_arready && pins.i_awid == pins.i_arid &&
        line_of(pins.i_awaddr) == line_of(pins.i_araddr)) {
      same_cycle++;
    }
  });
  struct Expected {
    int id;
    Line data;
    uint64_t mask;
  };
  std::deque<Expected> expected;
  int checked = 0;
  axi.r_hooks.push_back([&](uint64_t cycle, const REvent& beat) {
    if (expected.empty() || beat.id != expected.front().id) return;
    const Expected& want = expected.front();
    bool match = true;
    for (int i = 0; i < kLineBytes; i++) match = match && (!(want.mask >> i & 1) || beat.data[i] == want.data[i]);
    if (!match) {
      env.log.error(cycle, "test", "read of ID %d in the cycle of its AW lacks the write's bytes: %s", beat.id,
                    hex_line(beat.data).c_str());
    }
    checked++;
    expected.pop_front();
  });

  for (int k = 0; k < count; k++) {
    uint64_t line = base + 2 * k;
    int id = 1 + k % 8;
    WriteBurst burst = k % 3 == 2 ? axi.make_write(id, addr_of(line) + 8, 1, 4, kBurstIncr, 0, env.rng)
                                  : axi.make_lines(id, line, 1, 0, env.rng);
    Expected want{id, Line{}, 0};
    for (const auto& beat : burst.beats) {
      for (int i = 0; i < kLineBytes; i++) {
        if (beat.strb >> i & 1) want.data[i] = beat.data[i];
      }
      want.mask |= beat.strb;
    }
    // o_arready may fall while reads are open, so the pair starts from an idle bridge
    env.drain(20000);
    env.step(env.rng.range(0, 30));
    axi.write(std::move(burst));
    axi.read(read_of(id, addr_of(line), 0));
    expected.push_back(want);
    if (k % 4 == 3) {
      // an AR one cycle ahead of the AW to the same line is order free with it
      env.drain(20000);
      axi.read(read_of(id + 20, addr_of(line + 1), 0));
      env.step(1);
      axi.write(axi.make_lines(id + 20, line + 1, 1, 0, env.rng));
    }
  }
  settle(env);
  expect(env, same_cycle == count, "AW and AR of one ID and line met in one cycle %d times, expected %d", same_cycle,
         count);
  expect(env, checked == count, "%d reads checked, expected %d", checked, count);
  note(env, "%d AW and AR pairs in one cycle, each read carried its write", same_cycle);
}

// a snoop swept across the write-data handshake of a committed line: WB_PEND before, MISS after
TB_TEST(t_meet_snoop_posted, 400000) {
  start(env);
  const uint64_t base = 0xE60000;
  std::map<uint64_t, uint64_t> posted;
  std::map<uint64_t, uint64_t> snooped;
  std::map<uint64_t, int> answer;
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) { posted[event.line] = cycle; });
  env.home.snoop_hooks.push_back([&](uint64_t cycle, uint64_t line, int) { snooped[line] = cycle; });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int op) { answer[line] = op; });
  uint64_t spurious_at = 0;
  uint64_t spurious_line = 0;
  env.tickers.push_back([&](uint64_t cycle) {
    if (spurious_at && cycle == spurious_at) env.home.snoop_spurious(spurious_line);
  });

  std::vector<uint64_t> lines;
  for (int round = 0; round < 24; round++) {
    int offset = round % 8 - 4;
    uint64_t line = base + round;
    lines.push_back(line);
    WdHold hold(env);
    env.axi.write(env.axi.make_lines(1 + round % 4, line, 1, 0, env.rng));
    env.run_until([&] { return env.ports().o_hp_wd_valid && env.ports().o_hp_wd_addr == line; }, 20000,
                  "write data presented");
    uint64_t release = env.cycle() + 10;
    hold.release_at(release);
    uint64_t snoop_at = release + offset;
    if (offset <= 0) {
      env.agents.read_at(5, line, snoop_at);
    } else {
      spurious_at = snoop_at;
      spurious_line = line;
    }
    env.drain(20000);
  }
  settle(env);

  int before = 0;
  int after = 0;
  for (uint64_t line : lines) {
    if (!posted.count(line) || !snooped.count(line) || !answer.count(line)) {
      env.log.error(env.cycle(), "test", "line 0x%llx: posted %d, snooped %d, answered %d", ull(line),
                    static_cast<int>(posted.count(line)), static_cast<int>(snooped.count(line)),
                    static_cast<int>(answer.count(line)));
      continue;
    }
    bool early = snooped[line] < posted[line];
    int want = early ? kSrWbPend : kSrMiss;
    (early ? before : after)++;
    expect(env, answer[line] == want, "line 0x%llx snooped at cycle %llu, posted at %llu: answered %s, expected %s",
           ull(line), ull(snooped[line]), ull(posted[line]), sr_name(answer[line]), sr_name(want));
  }
  expect(env, before > 0 && after > 0, "%d snoops before and %d at or after the write-data handshake", before, after);
  note(env, "%d snoops before the write-data handshake answered WB_PEND, %d at or after it answered MISS", before, after);
}

// reads hold committed lines while a snoop comes: WB_PEND, and MISS once the lines have posted
TB_TEST(t_meet_pinned_snoop, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t base = 0xE70000;
  const int count = 4;
  const int id = 6;
  std::map<uint64_t, std::vector<int>> answers;
  std::map<uint64_t, int> home_reads;
  std::set<uint64_t> posted;
  std::set<uint64_t> granted;
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t line, int op) { answers[line].push_back(op); });
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce) home_reads[event.line]++;
  });
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) { posted.insert(event.line); });
  env.home.grant_hooks.push_back([&](uint64_t, uint64_t line, int, int) { granted.insert(line); });
  std::vector<Line> written;
  int r_seen = 0;
  std::vector<int> read_line;
  axi.r_hooks.push_back([&](uint64_t cycle, const REvent& beat) {
    if (beat.id != id) return;
    size_t n = static_cast<size_t>(r_seen++);
    if (n < read_line.size() && beat.data != written[read_line[n]]) {
      env.log.error(cycle, "test", "R beat %zu of line 0x%llx differs from the write held in the bridge", n,
                    ull(base + read_line[n]));
    }
  });

  WdHold hold(env);
  WriteBurst burst = axi.make_lines(id, base, count, 0, env.rng);
  for (const auto& beat : burst.beats) written.push_back(beat.data);
  axi.write(std::move(burst));
  env.run_until([&] { return granted.size() == static_cast<size_t>(count); }, 20000, "grants");
  env.step(40);

  axi.config().r_ready_percent = 0;
  for (int k = 0; k < count; k++) {
    for (int c = 0; c < 2; c++) {
      axi.read(read_of(id, addr_of(base + k), 0));
      read_line.push_back(k);
    }
    axi.read(read_of(id, addr_of(base + k), 7, 3));
    for (int beat = 0; beat < 8; beat++) read_line.push_back(k);
  }
  env.step(200);

  // snoops while the lines are committed and held by reads
  for (int k = 0; k < count; k++) env.agents.read_at(5, base + k, env.cycle() + 10 * k);
  env.step(100);
  hold.release();
  env.run_until([&] { return posted.size() == static_cast<size_t>(count); }, 20000, "lines posted");

  // snoops after the lines posted, with reads still waiting for R
  env.step(20);
  for (int k = 0; k < count; k++) {
    env.home.snoop_spurious(base + k);
    env.step(8);
  }
  env.step(40);
  axi.config().r_ready_percent = 100;
  settle(env);

  for (int k = 0; k < count; k++) {
    const std::vector<int>& seen = answers[base + k];
    bool ok = seen.size() == 2 && seen[0] == kSrWbPend && seen[1] == kSrMiss;
    expect(env, ok, "line 0x%llx: answers %s then %s, expected WB_PEND while held by reads and MISS once posted",
           ull(base + k), seen.size() > 0 ? sr_name(seen[0]) : "none", seen.size() > 1 ? sr_name(seen[1]) : "none");
    expect(env, home_reads[base + k] == 0, "line 0x%llx: %d RD_ONCE for a line held committed in the bridge",
           ull(base + k), home_reads[base + k]);
  }
  expect(env, r_seen == static_cast<int>(read_line.size()), "%d R beats, expected %zu", r_seen, read_line.size());
  note(env, "%d lines held by reads answered WB_PEND and then MISS, %d R beats from the buffer", count, r_seen);
}

// two starved trackers of one line, on one chain and on two chains
TB_TEST(t_meet_starved_same_line, 600000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t line = 0xE80010;
  env.apb_write(kRegIrqEnable, 1u << 4);
  env.agents.hammer(6, line, 0);
  std::vector<int> order;
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    if (event.line == line) order.push_back(event.tag);
  });
  std::vector<int> tags;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.line != line || event.op == kReqRdOnce) return;
    if (std::find(tags.begin(), tags.end(), event.tag) == tags.end()) tags.push_back(event.tag);
  });
  axi.write(axi.make_lines(1, line, 1, 0, env.rng));
  axi.write(axi.make_lines(2, line, 1, 0, env.rng));
  axi.write(axi.make_lines(2, line, 1, 0, env.rng));
  axi.write(axi.make_write(3, addr_of(line) + 16, 1, 4, kBurstIncr, 0, env.rng));
  env.run_until([&] { return axi.idle(); }, 200000, "writes of one line under the hammer");
  env.agents.stop_hammer();
  env.drain(50000);
  uint64_t starved = read_counter(env, kCntStarve);
  uint32_t status = env.apb_read(kRegIrqStatus);
  settle(env);
  expect(env, starved >= 2, "STARVE counts %llu trackers, expected at least two starved on one line", ull(starved));
  expect(env, status >> 4 & 1, "IRQ_STATUS.STARVE clear after %llu starved trackers", ull(starved));
  expect(env, order.size() == 4, "%zu writes of the line posted, expected 4", order.size());
  note(env, "%llu starved trackers, %zu writes of the line, hammer took it %llu times", ull(starved), order.size(),
       ull(env.agents.hammer_count()));
}

// trackers that re-request after every loss and reads ready at once, behind a held request channel
TB_TEST(t_meet_request_fair, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  env.home.config().read_latency = 4;
  env.home.config().grant_latency = 20;
  const uint64_t base = 0xE90000;
  const uint64_t release = env.cycle() + 600;
  env.home.config().req_hold.push_back({env.cycle() + 1, release - env.cycle() - 1});

  // W is held back, so the lines keep their trackers and leave the buffer to the reads
  bool w_open = false;
  axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return w_open; };
  std::set<uint64_t> waiting;
  for (int k = 0; k < 12; k++) {
    axi.write(axi.make_lines(1 + k % 8, base + 8 * k, 8, 0, env.rng));
    for (int i = 0; i < 8; i++) waiting.insert(base + 8 * k + i);
  }
  for (int k = 0; k < 64; k++) axi.read(read_of(30 + k % 4, addr_of(base + 0x1000 + k), 0));

  // an agent takes every granted line back at once, so its tracker requests again
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (line >= base && line < base + 96) env.agents.read_at(5, line, cycle + 1);
  });

  // the first read line waits from the release, so it issues within NTRK + NUM_RD - 1 other requests
  std::map<int, int> reads_issued;
  int worst_read = 0;
  uint64_t reads_waited = 0;
  uint64_t handshakes = 0;
  uint64_t first_read = 0;
  uint64_t last_read = 0;
  uint64_t widest_gap = 0;
  uint64_t last_own = 0;
  // the first NUM_RD read lines hold read entries and wait from the release, so no tracker
  // may issue twice before the last of their RD_ONCE
  std::map<int, int> tracker_issued;
  int worst_tracker = 0;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (cycle < release) return;
    handshakes++;
    if (event.op != kReqRdOnce && reads_waited < static_cast<uint64_t>(kNumReadEntries)) {
      worst_tracker = std::max(worst_tracker, ++tracker_issued[event.tag]);
    }
    if (event.op == kReqRdOnce) {
      if (!waiting.empty()) worst_read = std::max(worst_read, ++reads_issued[event.tag]);
      if (!first_read) first_read = handshakes;
      if (last_read && reads_waited < static_cast<uint64_t>(kNumReadEntries)) {
        widest_gap = std::max(widest_gap, handshakes - last_read);
      }
      last_read = handshakes;
      reads_waited++;
      return;
    }
    if (waiting.erase(event.line) && waiting.empty()) last_own = cycle;
  });
  env.run_until([&] { return axi.queued_writes() == 0 && axi.reads_open() >= static_cast<uint64_t>(kNumReadEntries); },
                2000, "AW and AR of the waiting lines");
  expect(env, env.cycle() + 200 < release, "AW and AR of the waiting lines taken only at cycle %llu", ull(env.cycle()));
  env.run_until([&] { return reads_waited >= static_cast<uint64_t>(kNumReadEntries) && !waiting.size(); }, 20000,
                "requests of the waiting trackers and reads");
  w_open = true;
  settle(env);
  expect(env, last_own > 0, "not every waiting line requested");
  expect(env, worst_read <= 1, "a read entry issued %d RD_ONCE while a tracker waited to request", worst_read);
  expect(env, worst_tracker <= 1, "a tracker issued %d requests before the first %d read entries had issued",
         worst_tracker, kNumReadEntries);
  const uint64_t bound = kNumTrackers + kNumReadEntries - 1;
  expect(env, first_read > 0 && first_read <= bound + 1, "the first RD_ONCE was request %llu after the release, bound %llu",
         ull(first_read), ull(bound + 1));
  note(env, "while the trackers waited a read entry issued at most %d RD_ONCE; first RD_ONCE was request %llu after the "
       "release, up to %llu requests between the first %d RD_ONCE; last waiting OWN %llu cycles after the release",
       worst_read, ull(first_read), ull(widest_gap), kNumReadEntries, ull(last_own - release));
}

// read lines and trackers waiting together while held write data leaves no read slot, then
// read slots freed one post at a time with R held, so every read turn ends for lack of a slot
TB_TEST(t_meet_request_fair_slots, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  HomeConfig& home = env.home.config();
  home.grant_latency = 8;
  home.read_latency = 4;
  home.req_ready_percent = 60;

  // buffer figures of the parameter table
  constexpr int kSlots = 128;
  constexpr int kReserve = 16;
  constexpr int kReadMin = kReserve + 2;
  constexpr uint64_t kReleaseMargin = 16;
  constexpr uint64_t kOfferMargin = 3;
  const int data_lines = kSlots - kReadMin - 2;
  const uint64_t data_base = 0xEB0000;
  const uint64_t first_base = 0xEB1000;
  const uint64_t late_base = 0xEB2000;
  const uint64_t read_base = 0xEB3000;
  const uint64_t partial = 0xEB4000;
  const int misses = 20;
  const int entry_misses = kNumReadEntries - 1;

  struct Req {
    uint64_t cycle;
    uint64_t shown;
    int op;
    int tag;
    uint64_t line;
  };
  std::vector<Req> reqs;
  std::map<uint64_t, int> line_tag;
  std::vector<std::pair<uint64_t, int>> freed;
  std::map<uint64_t, std::vector<uint64_t>> invs;
  std::set<uint64_t> granted;
  int phase = 1;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    reqs.push_back({cycle, env.home.request_shown(), event.op, event.tag, event.line});
    if (event.op != kReqRdOnce) line_tag[event.line] = event.tag;
  });
  env.home.post_hooks.push_back([&](uint64_t cycle, const WdEvent& event, uint64_t) {
    freed.push_back({cycle, event.line == partial ? 2 : 1});
  });
  env.home.answer_hooks.push_back([&](uint64_t cycle, uint64_t line, int op) {
    if (op == kSrInv || op == kSrInvData) invs[line].push_back(cycle);
  });

  // an agent takes every granted line of the set being hammered at once
  auto in_first = [&](uint64_t line) { return line >= first_base && line < first_base + 8; };
  auto in_late = [&](uint64_t line) { return line >= late_base && line < late_base + 16; };
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    granted.insert(line);
    if ((phase == 1 && in_first(line)) || (phase == 2 && in_late(line))) env.agents.read_at(5, line, cycle + 1);
  });

  // W of the hammered lines is held, so they never take a data slot
  bool w_open = false;
  axi.w_gate = [&](uint64_t, const WriteBurst& burst, size_t) {
    uint64_t line = burst.aw.addr >> kOffsetBits;
    return w_open || !(in_first(line) || in_late(line));
  };
  int data_beats = 0;
  axi.w_hooks.push_back([&](uint64_t, const WriteBurst& burst, size_t) {
    if (burst.aw.addr >= addr_of(data_base) && burst.aw.addr < addr_of(first_base)) data_beats++;
  });

  // a partial line committed and held: a data slot and an old-data slot
  WdHold hold(env);
  axi.write(axi.make_write(7, addr_of(partial) + 16, 1, 4, kBurstIncr, 0, env.rng));
  must(env.run_until([&] { return granted.count(partial) > 0; }, 5000, "GRANT_D of the partial line"));
  env.step(40);

  // full lines fill the buffer to OLD_SLOT_RESERVE + 2 free slots
  for (int k = 0; k < data_lines / 4; k++) axi.write(axi.make_lines(1 + k % 6, data_base + 8 * k, 4, 0, env.rng));
  must(env.run_until([&] { return data_beats == data_lines; }, 20000, "W of the full lines"));
  for (int k = 0; k < 2; k++) axi.write(axi.make_lines(8 + k, first_base + 4 * k, 4, 0, env.rng));
  for (int k = 0; k < 16; k++) axi.write(axi.make_lines(10 + k % 4, late_base + k, 1, 0, env.rng));

  // the first read line waits for the partial line to post, the others miss
  std::map<uint64_t, int> read_index;
  axi.read(read_of(7, addr_of(partial), 0));
  read_index[partial] = misses;
  env.step(50);
  for (int k = 0; k < misses; k++) {
    axi.read(read_of(30 + k % 4, addr_of(read_base + k), 0));
    read_index[read_base + k] = k;
  }
  must(env.run_until([&] { return axi.queued_reads() == 0; }, 5000, "AR of the read lines"));
  env.step(500);
  const uint64_t phase2 = env.cycle();

  // no read slot while the held lines keep their slots, and the trackers go on
  int rd_once_held = 0;
  std::map<int, int> first_issued;
  for (const Req& r : reqs) {
    if (r.op == kReqRdOnce) rd_once_held++;
    if (r.op != kReqRdOnce && in_first(r.line)) first_issued[r.tag]++;
  }
  expect(env, rd_once_held == 0, "%d RD_ONCE while %d full lines and a partial line held all but %d slots",
         rd_once_held, data_lines, kReadMin);
  int twice = 0;
  for (const auto& entry : first_issued) twice += entry.second >= 2;
  expect(env, twice == 8, "only %d of 8 hammered trackers requested again while the read lines had no read slot",
         twice);

  // R held, write data let through one cycle in 150, and around each of those cycles the
  // request channel held while a late line is taken back, so its tracker and the read line
  // given the freed slot wait together
  axi.config().r_ready_percent = 0;
  phase = 2;
  const int pulses = 18;
  hold.release_at(phase2 + 1);
  for (int p = 0; p < pulses; p++) {
    uint64_t accept = phase2 + 1 + 150 * p;
    home.wd_hold.push_back({accept + 1, p + 1 < pulses ? 149 : kForever});
    home.req_hold.push_back({accept - 10, 60});
    for (int k = 0; k < 2 && p > 0 && p <= 8; k++) env.agents.read_at(5, late_base + 2 * (p - 1) + k, accept - 12 + 3 * k);
  }
  env.step(150 * pulses + 100);
  const uint64_t phase3 = env.cycle();
  home.wd_hold.back().cycles = phase3 - home.wd_hold.back().start;
  axi.config().r_ready_percent = 100;
  phase = 3;
  w_open = true;
  home.req_ready_percent = 100;
  settle(env);

  // requests of other trackers and read entries first presented in a window
  auto worst_in = [&](uint64_t from, uint64_t to, int self, bool reads) {
    std::map<int, int> count;
    int worst = 0;
    for (const Req& r : reqs) {
      if (r.shown < from || r.shown >= to || (r.op == kReqRdOnce) != reads || (!reads && r.tag == self)) continue;
      worst = std::max(worst, ++count[r.tag]);
    }
    return worst;
  };
  std::vector<uint64_t> rd_once(misses + 1, 0);
  for (const Req& r : reqs) {
    if (r.op == kReqRdOnce && read_index.count(r.line) && !rd_once[read_index[r.line]]) {
      rd_once[read_index[r.line]] = r.cycle;
    }
  }
  auto free_lower = [&](uint64_t cycle) {
    int held = kSlots - kReadMin;
    for (const auto& post : freed) {
      if (post.first + kReleaseMargin <= cycle) held -= post.second;
    }
    for (const Req& r : reqs) held += r.op == kReqRdOnce && r.cycle <= cycle;
    return kSlots - held;
  };

  // a missed line waits once every line ahead of it has sent RD_ONCE and a read slot is free
  int read_windows = 0;
  int read_worst = 0;
  for (int k = 0; k < entry_misses; k++) {
    expect(env, rd_once[k] > phase2 && rd_once[k] < phase3, "read line %d: RD_ONCE at %llu, outside %llu to %llu", k,
           ull(rd_once[k]), ull(phase2), ull(phase3));
    if (rd_once[k] <= phase2 || (k > 0 && !rd_once[k - 1])) continue;
    uint64_t from = k > 0 ? std::max(phase2, rd_once[k - 1] + 1) : phase2;
    uint64_t start = rd_once[k];
    while (start > from && free_lower(start - 1) > kReadMin) start--;
    if (start == rd_once[k] || start + kOfferMargin >= rd_once[k]) continue;
    read_windows++;
    int worst = worst_in(start + kOfferMargin, rd_once[k], -1, false);
    read_worst = std::max(read_worst, worst);
    expect(env, worst <= 1, "read line %d waited from cycle %llu with a read slot free, and a tracker sent %d "
           "requests before its RD_ONCE at %llu", k, ull(start + kOfferMargin), worst, ull(rd_once[k]));
  }
  expect(env, read_windows >= entry_misses / 2, "only %d read lines waited with a read slot free", read_windows);

  // the partial line became ready only at its post, after every missed line
  for (int k = 0; k < entry_misses; k++) {
    expect(env, rd_once[misses] > rd_once[k], "read of the posted partial line sent RD_ONCE at %llu, before read "
           "line %d that was ready earlier (%llu)", ull(rd_once[misses]), k, ull(rd_once[k]));
  }

  // a tracker waits from the cycle after the handshake of its first INV
  int tracker_windows = 0;
  int tracker_worst = 0;
  int entry_worst = 0;
  for (const auto& entry : invs) {
    if (!in_late(entry.first) || !line_tag.count(entry.first)) continue;
    uint64_t from = entry.second.front() + 1;
    int tag = line_tag[entry.first];
    uint64_t to = 0;
    for (const Req& r : reqs) {
      if (r.op != kReqRdOnce && r.tag == tag && r.cycle >= from) {
        to = r.cycle;
        break;
      }
    }
    if (!to || to >= phase3) continue;
    tracker_windows++;
    int others = worst_in(from, to, tag, false);
    int entries = worst_in(from, to, -1, true);
    tracker_worst = std::max(tracker_worst, others);
    entry_worst = std::max(entry_worst, entries);
    expect(env, others <= 1 && entries <= 1, "tracker %d waited from cycle %llu to %llu, and another tracker sent %d "
           "and a read entry %d requests", tag, ull(from), ull(to), others, entries);
  }
  expect(env, tracker_windows >= 8, "only %d trackers re-requested after a loss while R was held", tracker_windows);
  note(env, "%d read lines waited with a slot free (worst %d requests of one tracker), %d trackers waited (worst %d "
       "of another tracker, %d of a read entry), no RD_ONCE while the slots were held", read_windows, read_worst,
       tracker_windows, tracker_worst, entry_worst);
}

// GRANT and GRANT_D of different tags presented in one cycle are both taken
TB_TEST(t_meet_grant_pair, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  const uint64_t base = 0xEA0000;
  // an OWN waits one cycle longer, so it meets the OWN_D accepted after it
  env.home.request_hooks.push_back(
      [&](uint64_t, const ReqEvent& event) { env.home.config().grant_latency = event.op == kReqOwn ? 81 : 80; });
  int pairs = 0;
  env.tickers.push_back([&](uint64_t cycle) {
    const Ports& pins = env.ports();
    if (cycle == 0 || env.in_reset()) return;
    if (pins.i_hp_rsp_valid && pins.i_hp_rd_valid && pins.i_hp_rd_op == kRddGrantD) {
      pairs++;
      expect(env, pins.o_hp_rsp_ready && pins.o_hp_rd_ready, "GRANT tag %d and GRANT_D tag %d in one cycle: ready %d %d",
             pins.i_hp_rsp_tag, pins.i_hp_rd_tag, pins.o_hp_rsp_ready, pins.o_hp_rd_ready);
    }
  });
  for (int k = 0; k < 64; k++) {
    int id = 1 + k % 8;
    axi.write(axi.make_lines(id, base + 4 * k, 1, 0, env.rng));
    axi.write(axi.make_write(id + 8, addr_of(base + 4 * k + 1) + 8, 1, 4, kBurstIncr, 0, env.rng));
  }
  settle(env);
  expect(env, pairs >= 8, "GRANT and GRANT_D met in one cycle only %d times", pairs);
  note(env, "GRANT and GRANT_D in one cycle %d times, %llu lines posted", pairs, ull(env.home.stats().writes));
}

}  // namespace tb
