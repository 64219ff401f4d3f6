#include <algorithm>
#include <map>
#include <memory>
#include <numeric>
#include <set>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kForever = 1ull << 40;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

uint64_t read_counter(Env& env, int counter) {
  uint64_t low = env.apb_read(kRegCntBase + kCntStride * counter);
  uint64_t high = env.apb_read(kRegCntBase + kCntStride * counter + 4);
  return high << 32 | low;
}

// write data held off from the next cycle until release()
class WdHold {
 public:
  explicit WdHold(Env& env) : env_(env), start_(env.cycle() + 1) {
    env.home.config().wd_hold.push_back({start_, kForever});
    index_ = env.home.config().wd_hold.size() - 1;
  }
  void release() {
    HoldOff& hold = env_.home.config().wd_hold[index_];
    hold.cycles = std::min(hold.cycles, env_.cycle() + 1 - start_);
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
  env.run_until([&] { return env.axi.queued_writes() == 0 && env.axi.writes_open() == 0; }, 100000,
                "B of the tracker wave");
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
// of one line, the lines posted while reads still hold them, then every tracker needed again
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
    env.run_until(
        [&] {
          for (int i = 0; i < lines; i++) {
            if (!granted.count(first + i)) return false;
          }
          return true;
        },
        20000, "grants of the held lines");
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

    // the lines post while reads still wait for R, and new lines take the freed slots
    hold.release();
    axi.config().r_ready_percent = 5;
    for (int k = 0; k < 16; k++) axi.write(axi.make_lines(40 + k % 4, 0xC80000 + 0x1000 * round + 8 * k, 8, 0, rng));
    env.run_until([&] { return axi.queued_writes() == 0 && axi.writes_open() == 0; }, 200000,
                  "writes behind the held reads");
    axi.config().r_ready_percent = 100;
    env.drain(100000);
    for (uint64_t line : twice) {
      pairs++;
      if (!home_reads.count(line)) pairs_from_buffer++;
    }

    // a tracker still held for a read would keep the next write of its line waiting
    for (int k = 0; k < lines; k += 8) axi.write(axi.make_lines(50 + round, first + k, 8, 0, rng));
    env.run_until([&] { return axi.queued_writes() == 0 && axi.writes_open() == 0; }, 50000,
                  "second writes of the read lines");
    axi.read(read_of(50 + round, addr_of(first), lines - 1));
    read_lines += lines;
    env.drain(100000);
  }

  tracker_wave(env, census, 0xCC0000, 20);
  env.drain(100000);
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

}  // namespace tb
