#include <algorithm>
#include <array>
#include <deque>
#include <map>
#include <set>

#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint64_t kForever = 1ull << 40;
// cycles from a handshake until the state that it frees counts as free inside the bridge
constexpr uint64_t kSettleCycles = 8;
constexpr int kPartialBurstBeats = 4;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

void must(bool reached) {
  if (!reached) throw WatchdogExpired();
}

bool same_bytes(const Line& a, const Line& b, uint64_t mask) {
  for (int i = 0; i < kLineBytes; i++) {
    if ((mask >> i & 1) && a[i] != b[i]) return false;
  }
  return true;
}

// bytes of one single-line burst merged in beat order, with its strobe mask and poison
struct Merged {
  Line data{};
  uint64_t mask = 0;
  bool poison = false;
};

Merged merge_beats(const WriteBurst& burst) {
  Merged out;
  for (const auto& beat : burst.beats) {
    for (int i = 0; i < kLineBytes; i++) {
      if (beat.strb >> i & 1) out.data[i] = beat.data[i];
    }
    out.mask |= beat.strb;
    out.poison = out.poison || beat.poison;
  }
  return out;
}

// a narrow INCR burst inside one line, never covering all of it
WriteBurst partial_write(Env& env, int id, uint64_t line, int user) {
  Rng& rng = env.rng;
  int size = rng.range(2, 4);
  int bytes = 1 << size;
  int offset = bytes * rng.range(1, kLineBytes / bytes - 1);
  int len = rng.range(0, std::min(kPartialBurstBeats, (kLineBytes - offset) / bytes) - 1);
  return env.axi.make_write(id, addr_of(line) + offset, len, size, kBurstIncr, user, rng, 10);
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

// Every read of these tests is one line sent to the home, so a read line waits to issue from
// kSettleCycles after its AR while fewer than NUM_RD read lines are in the bridge. A line leaves
// kSettleCycles after its R beat, not at its RD_DATA, because its read entry holds the data
// until R, which may wait up to AGE_LIMIT cycles behind the commit queue. For each RD_ONCE, the
// requests of every tracker within the wait that ends at it are counted.
class ReadWait {
 public:
  explicit ReadWait(Env& env) : env_(env) {
    env.tickers.push_back([this](uint64_t cycle) {
      const Ports& pins = env_.ports();
      if (cycle == 0 || !pins.i_rst_n || !pins.i_arvalid || !pins.o_arready) return;
      size_t lines = burst_lines(pins.i_araddr, pins.i_arlen, pins.i_arsize, pins.i_arburst).size();
      for (size_t i = 0; i < lines; i++) accepted_.push_back(cycle - 1);
    });
    env.axi.r_hooks.push_back([this](uint64_t cycle, const REvent& beat) {
      if (beat.last) returned_.push_back(cycle);
    });
    env.home.request_hooks.push_back([this](uint64_t cycle, const ReqEvent& event) { request(cycle, event); });
  }

  int worst() const { return worst_; }
  uint64_t reads() const { return issued_; }
  uint64_t longest_wait() const { return longest_; }
  uint64_t busiest_wait() const { return busiest_; }
  const std::string& worst_case() const { return worst_case_; }

 private:
  struct Issue {
    uint64_t cycle;
    int tag;
  };

  void request(uint64_t cycle, const ReqEvent& event) {
    if (event.op != kReqRdOnce) {
      trackers_.push_back({cycle, event.tag});
      return;
    }
    uint64_t start = issued_ ? last_read_ + 1 : 0;
    start = std::max(start, issued_ < accepted_.size() ? accepted_[issued_] + kSettleCycles : cycle);
    if (issued_ >= static_cast<uint64_t>(kNumReadEntries)) {
      uint64_t freeing = issued_ - kNumReadEntries;
      start = std::max(start, freeing < returned_.size() ? returned_[freeing] + kSettleCycles : cycle);
    }

    std::map<int, std::vector<uint64_t>> by_tag;
    uint64_t inside = 0;
    for (auto it = trackers_.rbegin(); it != trackers_.rend() && it->cycle >= start; ++it) {
      if (it->cycle >= cycle) continue;
      by_tag[it->tag].push_back(it->cycle);
      inside++;
    }
    if (start < cycle) longest_ = std::max(longest_, cycle - start);
    busiest_ = std::max(busiest_, inside);
    for (const auto& entry : by_tag) {
      int count = static_cast<int>(entry.second.size());
      if (count <= worst_) continue;
      worst_ = count;
      char text[256];
      snprintf(text, sizeof(text),
               "RD_ONCE %llu (line 0x%llx) at cycle %llu waited from cycle %llu; tracker %d issued %d requests, "
               "the first at cycle %llu and the last at %llu",
               ull(issued_), ull(event.line), ull(cycle), ull(start), entry.first, count, ull(entry.second.back()),
               ull(entry.second.front()));
      worst_case_ = text;
    }
    last_read_ = cycle;
    issued_++;
  }

  Env& env_;
  std::vector<uint64_t> accepted_;
  std::vector<uint64_t> returned_;
  std::vector<Issue> trackers_;
  uint64_t issued_ = 0;
  uint64_t last_read_ = 0;
  uint64_t longest_ = 0;
  uint64_t busiest_ = 0;
  int worst_ = 0;
  std::string worst_case_;
};

// buffer figures of the parameter table
constexpr int kNumSlots = 128;
constexpr int kOldSlotReserve = 16;
// cycles from a post until its tracker's slots may still count as held
constexpr uint64_t kReleaseCycles = 16;

// Every read watched here is one line sent to the home. A read line may take a read slot in a
// cycle in which, with every read line accepted ahead of it counted as holding one, more than
// OLD_SLOT_RESERVE + 2 slots are free and fewer than NUM_RD read slots are held, which is the
// rule for the n-th ready line. Slots are counted from the ports on the late side: a slot is
// taken kSettleCycles before its W beat, OWN_D or RD_ONCE is shown, a read slot is freed
// kSettleCycles after the R beat and a written line's slots kReleaseCycles after its post.
class SlotWait {
 public:
  explicit SlotWait(Env& env) : env_(env) {
    env.tickers.push_back([this](uint64_t cycle) {
      const Ports& pins = env_.ports();
      if (cycle == 0 || !pins.i_rst_n || !pins.i_arvalid || !pins.o_arready) return;
      index_[pins.i_araddr >> kOffsetBits] = reads_.size();
      reads_.push_back({pins.i_araddr >> kOffsetBits, cycle - 1});
    });
    env.axi.w_hooks.push_back([this](uint64_t cycle, const WriteBurst& burst, size_t beat) {
      std::vector<BeatLanes> lanes = beat_lanes(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst);
      if (beat == 0 || lanes[beat].line != lanes[beat - 1].line) takes_.push_back(cycle);
    });
    env.axi.r_hooks.push_back([this](uint64_t cycle, const REvent& beat) {
      if (beat.last && returned_ < reads_.size()) reads_[returned_++].returned = cycle;
    });
    env.home.request_hooks.push_back([this](uint64_t, const ReqEvent& event) {
      uint64_t shown = env_.home.request_shown();
      requests_.push_back({shown, event.op, event.tag});
      if (event.op == kReqOwnD && old_data_.insert(event.tag).second) takes_.push_back(shown);
      auto it = index_.find(event.line);
      if (event.op == kReqRdOnce && it != index_.end() && !reads_[it->second].shown) {
        reads_[it->second].shown = shown;
      }
    });
    env.home.post_hooks.push_back([this](uint64_t cycle, const WdEvent& event, uint64_t) {
      frees_.push_back(cycle);
      if (old_data_.erase(event.tag)) frees_.push_back(cycle);
    });
  }

  // request windows of every read line that could take a read slot before its RD_ONCE
  void check() {
    std::sort(takes_.begin(), takes_.end());
    std::sort(frees_.begin(), frees_.end());
    for (size_t k = 0; k < reads_.size(); k++) {
      const ReadLine& read = reads_[k];
      if (!read.shown) continue;
      issued_++;
      uint64_t start = 0;
      for (uint64_t t = read.accepted + kSettleCycles; t < read.shown && !start; t++) {
        if (may_take(k, t)) start = t;
      }
      if (!start) continue;
      waited_++;
      longest_ = std::max(longest_, read.shown - start);

      std::map<int, std::vector<uint64_t>> trackers;
      std::map<int, int> entries;
      uint64_t inside = 0;
      for (const Request& request : requests_) {
        if (request.shown < start || request.shown >= read.shown) continue;
        if (request.op != kReqRdOnce) {
          trackers[request.tag].push_back(request.shown);
          inside++;
        } else {
          worst_entry_ = std::max(worst_entry_, ++entries[request.tag]);
        }
      }
      busiest_ = std::max(busiest_, inside);
      for (const auto& entry : trackers) {
        int count = static_cast<int>(entry.second.size());
        if (count <= worst_) continue;
        worst_ = count;
        char text[256];
        snprintf(text, sizeof(text),
                 "read line %zu (line 0x%llx) could take a read slot from cycle %llu and showed RD_ONCE at cycle %llu; "
                 "tracker %d issued %d requests, the first at cycle %llu and the last at %llu",
                 k, ull(read.line), ull(start), ull(read.shown), entry.first, count, ull(entry.second.front()),
                 ull(entry.second.back()));
        worst_case_ = text;
      }
    }
  }

  uint64_t reads() const { return issued_; }
  uint64_t waited() const { return waited_; }
  int worst() const { return worst_; }
  int worst_entry() const { return worst_entry_; }
  uint64_t longest_wait() const { return longest_; }
  uint64_t busiest_wait() const { return busiest_; }
  const std::string& worst_case() const { return worst_case_; }

 private:
  struct ReadLine {
    uint64_t line;
    uint64_t accepted;
    uint64_t shown = 0;
    uint64_t returned = 0;
  };
  struct Request {
    uint64_t shown;
    int op;
    int tag;
  };

  bool may_take(size_t k, uint64_t t) const {
    auto count = [](const std::vector<uint64_t>& cycles, uint64_t last) {
      return static_cast<int>(std::upper_bound(cycles.begin(), cycles.end(), last) - cycles.begin());
    };
    int held = count(takes_, t + kSettleCycles) - (t >= kReleaseCycles ? count(frees_, t - kReleaseCycles) : 0);
    int reading = 0;
    for (size_t j = 0; j < reads_.size(); j++) {
      const ReadLine& other = reads_[j];
      if (j == k || (j > k && !other.shown)) continue;
      uint64_t from = j < k ? other.accepted : other.shown - std::min(other.shown, kSettleCycles);
      bool freed = other.returned && other.returned + kSettleCycles <= t;
      reading += from <= t && !freed;
    }
    return kNumSlots - held - reading > kOldSlotReserve + 2 && reading < kNumReadEntries;
  }

  Env& env_;
  std::vector<ReadLine> reads_;
  std::map<uint64_t, size_t> index_;
  size_t returned_ = 0;
  std::vector<Request> requests_;
  std::vector<uint64_t> takes_;
  std::vector<uint64_t> frees_;
  std::set<int> old_data_;
  uint64_t issued_ = 0;
  uint64_t waited_ = 0;
  uint64_t longest_ = 0;
  uint64_t busiest_ = 0;
  int worst_ = 0;
  int worst_entry_ = 0;
  std::string worst_case_;
};

}  // namespace

// read lines that find a read entry one at a time while every tracker requests and re-requests
// after losses: no tracker issues twice while a read line waits
TB_TEST(t_release_fair_entries, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  env.home.config().grant_latency = 12;
  env.home.config().read_latency = 20;
  ReadWait wait(env);
  const uint64_t base = 0x41000000;
  const uint64_t read_base = 0x42000000;
  const int lines_per_burst = 8;
  const int bursts = kNumTrackers / lines_per_burst;
  const int reads = 4 * kNumReadEntries;

  const int most_waves = 4;
  const uint64_t contended = 2 * kNumReadEntries;
  bool w_open = false;
  axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return w_open; };
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (line >= base && line < base + most_waves * kNumTrackers) env.agents.read_at(5, line, cycle + 1);
  });

  // waves until one read line has waited through enough tracker requests to test the rule
  int waves = 0;
  while (waves < most_waves && wait.busiest_wait() < contended) {
    const uint64_t first_line = base + waves * kNumTrackers;
    const uint64_t first_read = read_base + waves * reads;
    const uint64_t reads_before = wait.reads();
    waves++;
    w_open = false;

    // every read entry holds its line
    axi.config().r_ready_percent = 0;
    for (int k = 0; k < reads; k++) axi.read(read_of(41 + 2 * (k % 8), addr_of(first_read + k), 0));
    must(env.run_until([&] { return wait.reads() >= reads_before + kNumReadEntries; }, 2000,
                       "RD_ONCE of the first read lines"));

    // every tracker waits behind the request channel
    const uint64_t hold = 400;
    env.home.config().req_hold.push_back({env.cycle() + 1, hold});
    for (int k = 0; k < bursts; k++) {
      axi.write(axi.make_lines(1 + k, first_line + lines_per_burst * k, lines_per_burst, 0, env.rng));
    }
    env.step(hold - 20);
    axi.config().r_ready_percent = 3;
    must(env.run_until([&] { return wait.reads() == reads_before + reads; }, 20000, "every RD_ONCE"));
    axi.config().r_ready_percent = 100;
    w_open = true;
    must(env.drain(50000));
  }
  settle(env);

  expect(env, wait.busiest_wait() >= contended,
         "at most %llu tracker requests fell in one read line's wait in %d waves, too few to test the rule",
         ull(wait.busiest_wait()), waves);
  expect(env, wait.worst() <= 1, "a tracker issued more than once while a read line waited: %s",
         wait.worst_case().c_str());
  note(env, "%d waves, %llu RD_ONCE beside %llu ownership requests, longest read wait %llu cycles with up to %llu "
       "tracker requests, most from one tracker %d", waves, ull(wait.reads()),
       ull(env.home.stats().requests - wait.reads()), ull(wait.longest_wait()), ull(wait.busiest_wait()), wait.worst());
}

// read lines with no read slot, the buffer holding written lines down to the old-data reserve,
// while trackers of other lines lose ownership and request again, then read lines that may take
// a slot as the written lines post, beside new hammered trackers behind a held request channel
TB_TEST(t_release_fair_slots, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  env.home.config().grant_latency = 20;
  env.home.config().read_latency = 40;
  SlotWait wait(env);
  const uint64_t base = 0x43000000;
  const uint64_t gated = 0x43001000;
  const uint64_t read_base = 0x43002000;
  const int written_bursts = 14;
  const int lines_per_burst = 8;
  const int written_lines = written_bursts * lines_per_burst;
  const int gated_bursts = 2;
  const int late_bursts = 2;
  const int gated_lines = (gated_bursts + late_bursts) * lines_per_burst;
  const int reads = 24;
  const uint64_t request_hold = 60;

  // the lines whose W waits lose ownership at every grant
  bool w_open = false;
  axi.w_gate = [&](uint64_t, const WriteBurst& burst, size_t) { return w_open || line_of(burst.aw.addr) < gated; };
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (line >= gated && line < gated + gated_lines) env.agents.read_at(5, line, cycle + 1);
  });
  uint64_t beats = 0;
  axi.w_hooks.push_back([&](uint64_t, const WriteBurst&, size_t) { beats++; });
  std::vector<uint64_t> rd_once;
  std::map<uint64_t, std::vector<uint64_t>> gated_requests;
  env.home.request_hooks.push_back([&](uint64_t cycle, const ReqEvent& event) {
    if (event.op == kReqRdOnce) {
      rd_once.push_back(cycle);
    } else if (event.line >= gated && event.line < gated + gated_lines) {
      gated_requests[event.line].push_back(cycle);
    }
  });

  // written lines fill the buffer down to the old-data reserve
  WdHold hold(env);
  for (int k = 0; k < written_bursts; k++) {
    axi.write(axi.make_lines(1 + k, base + lines_per_burst * k, lines_per_burst, 0, env.rng));
  }
  must(env.run_until([&] { return beats >= static_cast<uint64_t>(written_lines); }, 20000, "W of the written lines"));
  env.step(40);

  // reads wait for a slot, then trackers of the gated lines start requesting
  for (int k = 0; k < reads; k++) axi.read(read_of(40 + k % 8, addr_of(read_base + k), 0));
  env.step(100);
  for (int k = 0; k < gated_bursts; k++) {
    axi.write(axi.make_lines(15 + k, gated + lines_per_burst * k, lines_per_burst, 0, env.rng));
  }
  env.step(600);

  // the request channel held across the release, so read lines that may take a slot wait beside
  // new trackers of hammered lines
  uint64_t early_reads = wait.reads();
  env.home.config().req_hold.push_back({env.cycle() + 1, request_hold});
  for (int k = 0; k < late_bursts; k++) {
    uint64_t line = gated + lines_per_burst * (gated_bursts + k);
    axi.write(axi.make_lines(15 + gated_bursts + k, line, lines_per_burst, 0, env.rng));
  }
  hold.release();
  env.step(200);
  w_open = true;
  settle(env);

  wait.check();

  // trackers went on while the read lines had no slot, and again while they took slots
  const int first_lines = gated_bursts * lines_per_burst;
  const int late_lines = late_bursts * lines_per_burst;
  int first_again = 0;
  int late_again = 0;
  for (const auto& entry : gated_requests) {
    bool late = entry.first >= gated + static_cast<uint64_t>(first_lines);
    bool again = entry.second.size() >= 2 && !rd_once.empty();
    if (again && !late && entry.second[1] < rd_once.front()) first_again++;
    if (again && late && entry.second[1] < rd_once.back()) late_again++;
  }
  expect(env, first_again == first_lines, "only %d of %d hammered trackers requested again before the first RD_ONCE",
         first_again, first_lines);
  expect(env, late_again == late_lines, "only %d of %d late hammered trackers requested again before the last RD_ONCE",
         late_again, late_lines);
  expect(env, wait.waited() >= static_cast<uint64_t>(kNumReadEntries / 2),
         "only %llu read lines could take a read slot before their RD_ONCE", ull(wait.waited()));
  expect(env, wait.reads() == static_cast<uint64_t>(reads), "%llu RD_ONCE, expected %d", ull(wait.reads()), reads);
  expect(env, wait.worst() <= 1, "a tracker issued more than once while a read line waited: %s",
         wait.worst_case().c_str());
  expect(env, wait.worst_entry() <= 1, "a read entry issued %d RD_ONCE while a read line waited", wait.worst_entry());
  note(env, "%llu of %d RD_ONCE issued while write data was held, %llu read lines could take a slot before their "
       "RD_ONCE, longest read wait %llu cycles with up to %llu tracker requests, most from one tracker %d",
       ull(early_reads), reads, ull(wait.waited()), ull(wait.longest_wait()), ull(wait.busiest_wait()), wait.worst());
}

// trackers that lose their line once and request again while read lines keep every read entry
// requesting, behind a throttled request channel: no other tracker and no read entry issues
// twice while a tracker waits
TB_TEST(t_release_fair_trackers, 400000) {
  start(env);
  AxiMaster& axi = env.axi;
  env.home.config().grant_latency = 20;
  env.home.config().read_latency = 6;
  env.home.config().req_ready_percent = 30;
  const uint64_t base = 0x4A000000;
  const uint64_t read_base = 0x4A100000;
  const int lines_per_burst = 8;
  const int bursts = 8;
  const int wave_lines = bursts * lines_per_burst;
  const int waves = 3;
  const int read_ids = 8;
  const int read_lines = 256;
  const size_t queued_reads = 8;
  auto hammered = [&](uint64_t line) { return line >= base && line < base + waves * wave_lines; };

  struct Request {
    uint64_t shown;
    int op;
    int tag;
    uint64_t line;
  };
  std::vector<Request> requests;
  std::map<uint64_t, uint64_t> first_loss;
  std::set<uint64_t> again;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    requests.push_back({env.home.request_shown(), event.op, event.tag, event.line});
    if (event.op != kReqRdOnce && first_loss.count(event.line)) again.insert(event.line);
  });
  env.home.answer_hooks.push_back([&](uint64_t cycle, uint64_t line, int op) {
    if ((op == kSrInv || op == kSrInvData) && hammered(line)) first_loss.emplace(line, cycle);
  });

  // an agent takes each line back at its first grant only, so no tracker starves
  std::set<uint64_t> granted;
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t line, int, int) {
    if (hammered(line) && granted.insert(line).second) env.agents.read_at(5, line, cycle + 1);
  });

  // reads of lines nobody writes, on IDs without writes, keep every read entry busy
  bool reading = true;
  uint64_t reads = 0;
  env.tickers.push_back([&](uint64_t) {
    while (reading && axi.queued_reads() < queued_reads) {
      axi.read(read_of(40 + static_cast<int>(reads % read_ids), addr_of(read_base + reads % read_lines), 0));
      reads++;
    }
  });

  // W held, so every tracker holds its line without data and never commits inside a wave
  bool w_open = false;
  axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return w_open; };
  for (int wave = 0; wave < waves; wave++) {
    const uint64_t first_line = base + wave * wave_lines;
    const size_t lost_before = again.size();
    w_open = false;
    for (int k = 0; k < bursts; k++) {
      axi.write(axi.make_lines(1 + k, first_line + lines_per_burst * k, lines_per_burst, 0, env.rng));
    }
    must(env.run_until([&] { return again.size() == lost_before + wave_lines; }, 20000,
                       "the request after the loss of every line of the wave"));
    w_open = true;
    must(env.run_until([&] { return axi.writes_open() == 0 && axi.queued_writes() == 0; }, 20000,
                       "B of every burst of the wave"));
  }
  reading = false;
  settle(env);

  // a tracker waits from the cycle after the handshake of its first INV to its next request
  int windows = 0;
  int contended = 0;
  int worst_tracker = 0;
  int worst_entry = 0;
  uint64_t busiest = 0;
  uint64_t longest = 0;
  std::string worst_case;
  for (const auto& loss : first_loss) {
    const uint64_t from = loss.second + 1;
    const Request* next = nullptr;
    for (const Request& request : requests) {
      if (request.op != kReqRdOnce && request.line == loss.first && request.shown >= from) {
        next = &request;
        break;
      }
    }
    if (!next) continue;
    windows++;
    longest = std::max(longest, next->shown - from);

    std::map<int, int> trackers;
    std::map<int, int> entries;
    uint64_t rd_once = 0;
    for (const Request& request : requests) {
      if (request.shown < from || request.shown >= next->shown) continue;
      if (request.op == kReqRdOnce) {
        worst_entry = std::max(worst_entry, ++entries[request.tag]);
        rd_once++;
      } else if (request.tag != next->tag) {
        worst_tracker = std::max(worst_tracker, ++trackers[request.tag]);
      }
    }
    busiest = std::max(busiest, rd_once);
    contended += rd_once >= static_cast<uint64_t>(kNumReadEntries);
    int tracker_most = 0;
    int entry_most = 0;
    for (const auto& entry : trackers) tracker_most = std::max(tracker_most, entry.second);
    for (const auto& entry : entries) entry_most = std::max(entry_most, entry.second);
    if ((tracker_most > 1 || entry_most > 1) && worst_case.empty()) {
      char text[256];
      snprintf(text, sizeof(text),
               "tracker %d (line 0x%llx) waited from cycle %llu to cycle %llu, while another tracker issued %d "
               "requests and a read entry %d RD_ONCE", next->tag, ull(loss.first), ull(from), ull(next->shown),
               tracker_most, entry_most);
      worst_case = text;
    }
  }

  expect(env, windows == waves * wave_lines, "%d trackers requested again after their first loss, expected %d",
         windows, waves * wave_lines);
  expect(env, contended >= wave_lines / 4, "only %d tracker waits held %d or more RD_ONCE, too few to test the rule",
         contended, kNumReadEntries);
  expect(env, worst_tracker <= 1 && worst_entry <= 1, "a tracker or read entry issued twice while a tracker waited: %s",
         worst_case.c_str());
  note(env, "%d tracker waits of up to %llu cycles, %d with %d or more RD_ONCE inside and up to %llu, %llu read lines; "
       "while a tracker waited another tracker issued at most %d requests and a read entry at most %d", windows,
       ull(longest), contended, kNumReadEntries, ull(busiest), ull(reads), worst_tracker, worst_entry);
}

// reads of a line on its writing ID and on others, a snoop, an agent write and a second write,
// each at its own offset from the AW of a full or partial, clean or poisoned line
TB_TEST(t_release_read_orders, 800000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0x44000000;
  const int rounds = 40;
  const int lanes = 4;
  const std::vector<int> same_delays = {0, 3, 30, 90, 200, 400};
  const std::vector<int> snoop_delays = {-1, 0, 20, 85, 100, 150, 300};
  const std::vector<uint64_t> wd_holds = {0, 150, 400};

  struct Probe {
    uint64_t line;
    Merged write;
    bool home_poison;
    uint64_t protect;
    bool expect_poison;
  };
  std::map<int, Probe> probes;
  std::map<int, int> reads_open;
  std::multimap<uint64_t, std::function<void()>> actions;
  env.tickers.push_back([&](uint64_t cycle) {
    while (!actions.empty() && actions.begin()->first <= cycle) {
      auto action = std::move(actions.begin()->second);
      actions.erase(actions.begin());
      action();
    }
  });

  int checked = 0;
  int poisoned = 0;
  int probes_written = 0;
  axi.r_hooks.push_back([&](uint64_t cycle, const REvent& beat) {
    auto open = reads_open.find(beat.id);
    if (open == reads_open.end() || open->second == 0) return;
    open->second--;
    const Probe& probe = probes.at(beat.id);
    if (!same_bytes(beat.data, probe.write.data, probe.protect)) {
      env.log.error(cycle, "test", "read on ID %d of line 0x%llx after its write lacks the write's bytes %016llx: %s",
                    beat.id, ull(probe.line), ull(probe.protect), hex_line(beat.data, probe.protect).c_str());
    }
    int want = probe.expect_poison ? kRespSlverr : kRespOkay;
    if (beat.resp != want) {
      env.log.error(cycle, "test", "read on ID %d of line 0x%llx ended RRESP %d, expected %d (write poison %d, "
                    "mask %016llx, home poisoned %d)", beat.id, ull(probe.line), beat.resp, want, probe.write.poison,
                    ull(probe.write.mask), probe.home_poison);
    }
    checked++;
    poisoned += probe.expect_poison;
  });

  axi.aw_hooks.push_back([&](uint64_t cycle, const WriteBurst& burst) {
    auto it = probes.find(burst.aw.id);
    if (it == probes.end() || line_of(burst.aw.addr) != it->second.line) return;
    Probe& probe = it->second;
    int id = burst.aw.id;
    probes_written++;
    uint64_t line = probe.line;

    // same-ID read, other-ID read and a snoop, each at its own offset
    int same = same_delays[rng.below(same_delays.size())];
    int reads = rng.percent(30) ? 2 : 1;
    for (int n = 0; n < reads; n++) {
      actions.emplace(cycle + same + 40 * n, [&axi, &reads_open, id, line] {
        reads_open[id]++;
        axi.read(read_of(id, addr_of(line), 0));
      });
    }
    int other = 40 + id % lanes;
    actions.emplace(cycle + rng.range(0, 400), [&axi, other, line] { axi.read(read_of(other, addr_of(line), 0)); });
    int snoop = snoop_delays[rng.below(snoop_delays.size())];
    if (snoop >= 0) env.agents.read_at(5, line, cycle + snoop);

    // an agent writes other bytes, and a second ID writes a partial line later in allocation order
    if (rng.percent(25)) {
      Line data;
      rng.fill(data);
      uint64_t mask = rng.next() & ~probe.write.mask;
      probe.protect &= ~mask;
      env.agents.own_at(6, line, mask, data, cycle + rng.range(0, 400));
    }
    if (rng.percent(15)) {
      WriteBurst second = partial_write(env, 50 + id % lanes, line, 0);
      for (auto& beat : second.beats) beat.poison = false;
      probe.protect &= ~merge_beats(second).mask;
      actions.emplace(cycle + rng.range(1, 300), [&axi, second] { axi.write(second); });
    }
  });

  for (int round = 0; round < rounds; round++) {
    probes.clear();
    reads_open.clear();
    uint64_t hold = wd_holds[rng.below(wd_holds.size())];
    if (hold) env.home.config().wd_hold.push_back({env.cycle() + 1, hold});
    if (rng.percent(25)) env.home.config().req_hold.push_back({env.cycle() + 1, 60});

    for (int lane = 0; lane < lanes; lane++) {
      uint64_t line = base + 8 * (lanes * round + lane);
      int id = 1 + (lanes * round + lane) % 12;
      bool home_poison = rng.percent(30);
      if (home_poison) env.home.set_poison(line, true);
      int user = rng.percent(30) ? 1 << kAwuserStash | rng.range(0, kNumCores - 1) << kAwuserCoreLsb : 0;
      bool whole = rng.percent(50);
      WriteBurst burst = whole ? axi.make_lines(id, line, 1, user, rng) : partial_write(env, id, line, user);
      if (rng.percent(50)) burst.beats[rng.below(burst.beats.size())].poison = true;
      Merged write = merge_beats(burst);
      bool expect_poison = write.poison || (write.mask != kFullMask && home_poison);
      probes[id] = Probe{line, write, home_poison, write.mask, expect_poison};
      axi.write(std::move(burst));
    }
    auto round_done = [&] { return probes_written == lanes * (round + 1) && actions.empty() && !env.agents.pending(); };
    must(env.run_until(round_done, 20000, "the round's accesses"));
    must(env.drain(50000));
    for (const auto& entry : reads_open) {
      expect(env, entry.second == 0, "round %d: %d reads on ID %d not returned", round, entry.second, entry.first);
    }
  }
  uint64_t from_buffer = env.apb_read(kRegCntBase + kCntStride * kCntRdBuf);
  uint64_t from_home = env.apb_read(kRegCntBase + kCntStride * kCntRdHome);
  settle(env);
  expect(env, checked >= rounds * lanes, "%d reads on the writing ID checked, expected at least %d", checked,
         rounds * lanes);
  expect(env, from_buffer > 0 && from_home > 0, "%llu read lines copied from the buffer and %llu sent to the home, "
         "expected both", ull(from_buffer), ull(from_home));
  note(env, "%d reads on the writing ID checked against their write, %d of them poisoned, %llu read lines from the "
       "buffer and %llu from the home, %llu lines posted, %llu snoops", checked, poisoned, ull(from_buffer),
       ull(from_home), ull(env.home.stats().writes), ull(env.home.stats().snoops));
}

// resets alone, over committed lines, half-sent reads and waiting snoop answers, each followed
// by a rewrite, a read and a snoop of the same lines in the first cycle after it
TB_TEST(t_release_reset_stale, 600000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const int rounds = 12;
  const int lines = 8;
  const int rewritten = 2;
  const int reader = 30;
  // cycles from the late RD_ONCE to the reset, inside the home's recall from the agent
  const uint64_t late_reset = 10;
  enum Situation { kIdle, kCommitted, kReading, kSnooped, kSituations };

  std::map<uint64_t, Line> expected;
  std::deque<uint64_t> read_order;
  int stale = 0;
  int checked = 0;
  int id = 0;
  axi.r_hooks.push_back([&](uint64_t cycle, const REvent& beat) {
    if (beat.id != id || read_order.empty()) return;
    uint64_t line = read_order.front();
    read_order.pop_front();
    checked++;
    if (beat.data != expected[line]) {
      stale++;
      env.log.error(cycle, "test", "line 0x%llx read on ID %d after reset: %s, expected %s", ull(line), beat.id,
                    hex_line(beat.data).c_str(), hex_line(expected[line]).c_str());
    }
  });

  bool w_open = true;
  axi.w_gate = [&](uint64_t, const WriteBurst&, size_t) { return w_open; };
  env.reset_hooks.push_back([&](uint64_t) { axi.clear_queued(); });

  // late RD_ONCE still outstanding at a reset
  uint64_t late_line = 0;
  bool late_open = false;
  int late_dropped = 0;
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce && event.line == late_line) late_open = true;
  });
  env.home.read_data_hooks.push_back([&](uint64_t, uint64_t line, int) {
    if (line == late_line) late_open = false;
  });
  env.reset_hooks.push_back([&](uint64_t) {
    late_dropped += late_open;
    late_open = false;
  });

  for (int round = 0; round < rounds; round++) {
    const uint64_t base = 0x45000000 + 0x100 * round;
    const uint64_t late_read = base + 0x90;
    late_line = late_read;
    const int situation = round % kSituations;
    id = 1 + round % 6;
    read_order.clear();
    env.home.config().read_latency = 80;
    const uint64_t grants = env.home.stats().grants;
    const uint64_t beats = axi.r_beats();

    // the state at the reset
    if (situation == kCommitted) {
      env.home.config().wd_hold.push_back({env.cycle() + 1, kForever});
      axi.write(axi.make_lines(id, base, lines, 0, rng));
      must(env.run_until([&] { return env.home.stats().grants >= grants + lines; }, 5000, "grants of the held lines"));
      axi.config().r_ready_percent = 0;
      axi.read(read_of(id, addr_of(base), lines - 1));
      env.step(60 + rng.below(40));
    } else if (situation == kReading) {
      env.home.config().read_latency = 200;
      axi.config().r_ready_percent = 10;
      axi.read(read_of(reader, addr_of(base), lines - 1));
      axi.read(read_of(reader + 1, addr_of(base + 0x80), 1));
      must(env.run_until([&] { return axi.r_beats() > beats; }, 5000, "the first R beat"));

      // a late read whose RD_ONCE waits at the home behind an agent's recall across the reset,
      // the agent taking the line with an empty mask so that memory keeps its value
      Line untouched{};
      env.agents.own_at(6, late_read, 0, untouched, env.cycle());
      axi.read(read_of(reader + 2, addr_of(late_read), 0));
      must(env.run_until([&] { return late_open; }, 200, "the late RD_ONCE"));
      env.step(rng.below(late_reset));
    } else if (situation == kSnooped) {
      w_open = false;
      axi.write(axi.make_lines(id, base, lines / 2, 0, rng));
      for (int k = lines / 2; k < lines; k++) axi.write(partial_write(env, id, base + k, 0));
      must(env.run_until([&] { return env.home.stats().grants >= grants + lines / 2; }, 5000,
                         "grants of the owned lines"));
      env.home.config().sr_hold.push_back({env.cycle() + 1, 200});
      for (int k = 0; k < lines; k++) env.agents.read_at(5, base + k, env.cycle() + k);
      env.step(40 + rng.below(20));
    } else {
      env.step(rng.below(30));
    }

    int held = 0;
    for (int k = 0; k < lines; k++) held += env.home.bridge_owns(base + k);
    if (situation == kCommitted || situation == kSnooped) {
      expect(env, held > 0, "round %d: the bridge held none of the lines when reset was asserted", round);
    }
    if (situation == kReading) {
      uint64_t sent = axi.r_beats() - beats;
      expect(env, sent > 0 && sent < static_cast<uint64_t>(lines), "round %d: %llu R beats before the reset, expected "
             "part of the burst", round, ull(sent));
    }

    env.reset(rng.range(1, 3));
    env.home.config().wd_hold.clear();
    env.home.config().sr_hold.clear();
    axi.config().r_ready_percent = 100;
    w_open = true;
    for (int k = 0; k < lines; k++) {
      expect(env, !env.home.bridge_owns(base + k), "round %d: line 0x%llx still held after reset", round,
             ull(base + k));
      expected[base + k] = env.home.memory(base + k);
    }

    // rewrites, a read of every line and a snoop, shown from the reset cycle that follows so
    // that they are taken in the first cycle after reset
    WriteBurst burst = axi.make_lines(id, base, rewritten, 0, rng);
    for (int k = 0; k < rewritten; k++) expected[base + k] = burst.beats[k].data;
    axi.write(std::move(burst));
    axi.read(read_of(id, addr_of(base), lines - 1));
    for (int k = 0; k < lines; k++) read_order.push_back(base + k);
    env.home.snoop_spurious(base + lines - 1);
    env.step(2);
    const Ports& pins = env.ports();
    expect(env, pins.i_awvalid && pins.o_awready && pins.i_arvalid && pins.o_arready && pins.i_hp_snp_valid &&
                    pins.o_hp_snp_ready,
           "round %d: AW %d/%d, AR %d/%d or snoop %d/%d not taken in the first cycle after reset", round,
           pins.i_awvalid, pins.o_awready, pins.i_arvalid, pins.o_arready, pins.i_hp_snp_valid, pins.o_hp_snp_ready);
    must(env.drain(50000));
    expect(env, read_order.empty(), "round %d: %zu lines of the read after reset not returned", round,
           read_order.size());
  }
  settle(env);
  expect(env, checked == rounds * lines, "%d lines read after reset, expected %d", checked, rounds * lines);
  const int reading_rounds = (rounds + kSituations - 1 - kReading) / kSituations;
  expect(env, late_dropped == reading_rounds, "a late RD_ONCE was outstanding at %d resets, expected %d", late_dropped,
         reading_rounds);
  note(env, "%d resets, %d of them with a late RD_ONCE outstanding, %d lines read in the first cycle after them, %d "
       "stale", rounds, late_dropped, checked, stale);
}

// every kind of traffic at once on 48 shared lines, with resets, then the counters against the
// port events since the last reset
TB_TEST(t_release_mix, 3000000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0x46000000;
  const int pool = 48;
  const int ids = 24;
  const uint64_t cycles = env.options().full ? 200000 : 30000;
  const uint64_t reset_gap = 6000;
  const uint64_t read_reach = 500;

  axi.config().w_valid_percent = 85;
  axi.config().aw_valid_percent = 80;
  axi.config().ar_valid_percent = 80;
  axi.config().b_ready_percent = 70;
  axi.config().r_ready_percent = 70;
  axi.config().w_early = true;
  env.home.config().grant_latency = 40;
  env.home.config().read_latency = 40;
  env.home.config().wd_ready_percent = 85;
  env.home.config().req_ready_percent = 85;
  env.home.config().sr_ready_percent = 90;
  env.home.config().spurious_snoop_percent = 1;
  for (int line = 0; line < pool; line += 5) env.home.set_poison(base + line, true);

  // stash windows over parts of the pool
  const int windows = 3;
  for (int w = 0; w < windows; w++) {
    uint32_t window = kRegWinBase + kWinStride * w;
    env.apb_write(window, static_cast<uint32_t>(addr_of(base + 16 * w)));
    env.apb_write(window + 4, static_cast<uint32_t>(addr_of(base) >> 32));
    env.apb_write(window + 8, static_cast<uint32_t>(addr_of(base + 16 * w + 9)));
    env.apb_write(window + 12, static_cast<uint32_t>(addr_of(base) >> 32));
    env.apb_write(window + 16, 1 | static_cast<uint32_t>(3 + w) << 8);
  }

  // counter events seen at the ports since the last reset
  uint64_t rd_once = 0;
  uint64_t rd_data = 0;
  std::array<uint64_t, kNumCounters> events{};
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) { rd_once += event.op == kReqRdOnce; });
  env.home.read_data_hooks.push_back([&](uint64_t, uint64_t, int) { rd_data++; });
  env.home.post_hooks.push_back([&](uint64_t, const WdEvent& event, uint64_t) {
    events[kCntCommit]++;
    events[kCntStash] += event.op == kWdStash;
    events[kCntPoison] += event.poison;
  });
  env.home.snoop_hooks.push_back([&](uint64_t, uint64_t, int) { events[kCntSnoop]++; });
  env.home.answer_hooks.push_back([&](uint64_t, uint64_t, int op) {
    events[kCntSnpHit] += op != kSrMiss;
    events[kCntLoss] += op == kSrInv || op == kSrInvData;
  });
  axi.b_hooks.push_back([&](uint64_t, int, int resp) { events[kCntBerr] += resp == kRespSlverr; });
  env.reset_hooks.push_back([&](uint64_t) {
    rd_once = rd_data = 0;
    events.fill(0);
  });

  bool traffic = true;
  uint64_t resets = 0;
  uint64_t resets_reading = 0;
  uint64_t next_reset = env.cycle() + reset_gap / 2 + rng.below(reset_gap);
  uint64_t bursts = 0;
  env.reset_hooks.push_back([&](uint64_t) { axi.clear_queued(); });
  env.tickers.push_back([&](uint64_t cycle) {
    if (!traffic || env.in_reset()) return;
    while (axi.queued_writes() + axi.queued_reads() < 6) {
      int id = static_cast<int>(rng.below(ids)) * 2 + 1;
      int kind = rng.range(0, 9);
      int size = rng.range(0, 6);
      int burst = kind < 6 ? kBurstIncr : (kind < 8 ? kBurstWrap : kBurstFixed);
      int len = burst == kBurstWrap ? (1 << rng.range(1, 4)) - 1 : rng.range(0, burst == kBurstFixed ? 7 : 15);
      uint64_t addr = addr_of(base + rng.below(pool - 16)) + rng.below(kLineBytes);
      if (burst == kBurstWrap) addr &= ~((1ull << size) - 1);
      if (rng.percent(40)) {
        axi.read(ArEvent{id, addr, len, size, burst, false});
      } else {
        int user = static_cast<int>(rng.below(256));
        axi.write(axi.make_write(id, addr, len, size, burst, user, rng, rng.percent(25) ? 10 : 0, 2));
      }
      bursts++;
    }
    if (rng.percent(1.5)) env.agents.read_at(4 + rng.range(0, 3), base + rng.below(pool), cycle + rng.range(0, 60));
    if (rng.percent(0.5)) {
      Line data;
      rng.fill(data);
      uint64_t mask = rng.percent(30) ? kFullMask : rng.next();
      env.agents.own_at(8 + rng.range(0, 3), base + rng.below(pool), mask, data, cycle + rng.range(0, 60));
    }
    if (rng.percent(0.2)) env.home.config().req_hold.push_back({cycle + 1, static_cast<uint64_t>(rng.range(20, 200))});
    if (rng.percent(0.2)) env.home.config().wd_hold.push_back({cycle + 1, static_cast<uint64_t>(rng.range(20, 300))});
    if (rng.percent(0.1)) env.home.config().sr_hold.push_back({cycle + 1, static_cast<uint64_t>(rng.range(5, 60))});
    if (rng.percent(0.2)) {
      ApbOp op;
      op.write = rng.percent(50);
      op.addr = op.write ? kRegCtrl : kRegCntBase + kCntStride * static_cast<uint32_t>(rng.below(kNumCounters));
      op.data = static_cast<uint32_t>(rng.below(2));
      env.apb.push(std::move(op));
    }
  });

  while (env.cycle() < cycles) {
    env.step(1);
    if (env.cycle() < next_reset) continue;

    // the reset waits a little for an RD_ONCE to be outstanding
    for (uint64_t wait = 0; wait < read_reach && rd_once == rd_data; wait++) env.step(1);
    resets_reading += rd_once > rd_data;
    env.assert_reset(rng.range(1, 3));
    resets++;
    next_reset = env.cycle() + reset_gap / 2 + rng.below(reset_gap);
  }
  traffic = false;
  env.home.config().spurious_snoop_percent = 0;
  env.home.config().req_hold.clear();
  env.home.config().wd_hold.clear();
  env.home.config().sr_hold.clear();
  must(env.drain(400000));

  // counts are exact once the bridge is idle
  events[kCntRdHome] = rd_once;
  const std::vector<int> compared = {kCntCommit, kCntStash, kCntBerr, kCntPoison, kCntSnoop, kCntSnpHit, kCntLoss,
                                     kCntRdHome, kCntPerr};
  for (int counter : compared) {
    uint32_t low = env.apb_read(kRegCntBase + kCntStride * counter);
    uint64_t value = static_cast<uint64_t>(env.apb_read(kRegCntBase + kCntStride * counter + 4)) << 32 | low;
    expect(env, value == events[counter], "counter %d reads %llu after the last reset, %llu events seen at the ports",
           counter, ull(value), ull(events[counter]));
  }
  settle(env);
  expect(env, resets_reading > 0, "no RD_ONCE was outstanding at any of %llu resets", ull(resets));
  note(env, "%llu bursts, %llu resets (%llu with RD_ONCE outstanding), %llu lines posted (%llu stashed, %llu since the "
       "last reset), %llu R beats, %llu snoops", ull(bursts), ull(resets), ull(resets_reading),
       ull(env.home.stats().writes), ull(env.home.stats().stashes), ull(events[kCntCommit]), ull(axi.r_beats()),
       ull(env.home.stats().snoops));
}

// eight lines hammered at different rates: full lines on two IDs held to the commit bound, one
// line of each ID its own and two written by both, and partial, poisoned and relaxed lines on
// four more IDs shared with reads
TB_TEST(t_release_hammer_shared, 1500000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t bounded = 0x47000000;
  const uint64_t shared = 0x47000010;
  const int hammered = 4;
  const std::vector<int> gaps = {0, 6, 25, 70};
  const int bursts = 240;
  for (int i = 0; i < hammered; i++) {
    env.agents.hammer(6 + i, bounded + i, gaps[i]);
    env.agents.hammer(10 + i, shared + i, gaps[hammered - 1 - i]);
  }
  BoundCheck bound(env, {1, 2});
  env.apb_write(kRegIrqEnable, 1u << 4);

  uint64_t pinned_reads = 0;
  for (int k = 0; k < bursts; k++) {
    int kind = static_cast<int>(rng.below(6));
    if (kind < 2) {
      int id = 1 + kind;
      uint64_t line = rng.percent(50) ? bounded + 2 * kind : bounded + 1 + 2 * rng.below(2);
      axi.write(axi.make_lines(id, line, 1, 0, rng));
    } else {
      int id = 1 + kind;
      uint64_t line = shared + rng.below(hammered);
      int user = kind == 5 ? 1 << kAwuserRelaxed : 0;
      if (rng.percent(50)) {
        WriteBurst burst = partial_write(env, id, line, user);
        if (rng.percent(10)) burst.beats.back().poison = true;
        axi.write(std::move(burst));
      } else {
        axi.write(axi.make_lines(id, line, 1, user, rng));
      }
      if (rng.percent(50)) {
        int reader = rng.percent(50) ? id : 20 + kind;
        bool narrow = rng.percent(20);
        axi.read(read_of(reader, addr_of(line), narrow ? 3 : 0, narrow ? 4 : 6));
        pinned_reads++;
      }
    }
    must(env.run_until([&] { return axi.queued_writes() + axi.queued_reads() < 6; }, 50000, "queue room"));
  }
  must(env.run_until([&] { return axi.idle(); }, 200000, "writes and reads under the hammers"));
  env.agents.stop_hammer();
  must(env.drain(100000));

  uint64_t starved = env.apb_read(kRegCntBase + kCntStride * kCntStarve);
  uint64_t losses = env.apb_read(kRegCntBase + kCntStride * kCntLoss);
  uint32_t status = env.apb_read(kRegIrqStatus);
  settle(env);
  bound.check();
  expect(env, bound.crossed() > 0, "no bounded line followed a write of the line on the other ID");
  expect(env, starved > 0, "no tracker starved under %d hammering agents", 2 * hammered);
  expect(env, status >> 4 & 1, "IRQ_STATUS.STARVE clear after %llu starved trackers", ull(starved));
  note(env, "%d bursts and %llu reads on 8 hammered lines, %llu losses, %llu starved trackers, hammers took the lines "
       "%llu times, %llu bounded lines after a write of the line on the other ID", bursts, ull(pinned_reads), ull(losses),
       ull(starved), ull(env.agents.hammer_count()), ull(bound.crossed()));
}

// GRANT, GRANT_D and RD_DATA repeated right after the real one with other data and poison, and
// GRANT_D or GRANT for trackers whose OWN or OWN_D was just accepted, under full and partial
// writes and reads: each is dropped and counted, and no line changes
TB_TEST(t_release_stray_messages, 600000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0x48000000;
  const uint64_t decoy = 0x48100000;
  const int bursts = 300;
  const double stray_percent = 30;
  env.apb_write(kRegIrqEnable, 1u << 0);

  // strays carry another line's data with poison, so a stray that is taken shows in the data
  int strays = 0;
  std::set<uint64_t> real_grant;
  std::set<uint64_t> real_read_data;
  auto stray = [&](int op, int tag) {
    env.home.inject(op, tag, decoy + rng.below(64), true);
    strays++;
  };
  env.home.grant_hooks.push_back([&](uint64_t cycle, uint64_t, int tag, int op) {
    (op == kReqOwn ? real_grant : real_read_data).insert(cycle);
    if (rng.percent(stray_percent)) stray(op, tag);
  });
  env.home.read_data_hooks.push_back([&](uint64_t cycle, uint64_t, int tag) {
    real_read_data.insert(cycle);
    if (rng.percent(stray_percent)) stray(kReqRdOnce, tag);
  });
  env.home.request_hooks.push_back([&](uint64_t, const ReqEvent& event) {
    if (event.op == kReqRdOnce || !rng.percent(stray_percent)) return;
    stray(event.op == kReqOwn ? kReqOwnD : kReqOwn, event.tag);
  });

  // dropped messages seen at the ports, a cycle later
  uint64_t dropped_cycles = 0;
  uint32_t causes = 0;
  int last_tag = -1;
  env.tickers.push_back([&](uint64_t cycle) {
    const Ports& pins = env.ports();
    if (cycle == 0 || !pins.i_rst_n) return;
    bool grant = pins.i_hp_rsp_valid && pins.o_hp_rsp_ready && !real_grant.count(cycle - 1);
    bool read_data = pins.i_hp_rd_valid && pins.o_hp_rd_ready && !real_read_data.count(cycle - 1);
    if (grant) {
      causes |= 1u << 0;
      last_tag = pins.i_hp_rsp_tag;
    }
    if (read_data) {
      causes |= pins.i_hp_rd_op == kRddGrantD ? 1u << 1 : 1u << 2;
      last_tag = pins.i_hp_rd_tag;
    }
    dropped_cycles += grant || read_data;
  });

  for (int k = 0; k < bursts; k++) {
    int id = 1 + static_cast<int>(rng.below(12));
    uint64_t line = base + rng.below(256);
    if (rng.percent(50)) {
      axi.write(axi.make_lines(id, line, rng.range(1, 4), 0, rng));
    } else {
      axi.write(partial_write(env, id, line, 0));
    }
    if (rng.percent(40)) axi.read(read_of(rng.percent(50) ? id : 30 + id, addr_of(line), 0));
    must(env.run_until([&] { return axi.queued_writes() + axi.queued_reads() < 6; }, 50000, "queue room"));
  }
  must(env.run_until([&] { return axi.idle(); }, 200000, "writes and reads beside the strays"));
  must(env.drain(50000));

  uint32_t low = env.apb_read(kRegCntBase + kCntStride * kCntPerr);
  uint64_t counted = static_cast<uint64_t>(env.apb_read(kRegCntBase + kCntStride * kCntPerr + 4)) << 32 | low;
  uint32_t status = env.apb_read(kRegPerrStatus);
  uint32_t irq = env.apb_read(kRegIrqStatus);
  settle(env);
  expect(env, dropped_cycles > 0 && counted == dropped_cycles, "PERR counts %llu, %llu cycles with a stray message",
         ull(counted), ull(dropped_cycles));
  expect(env, (status & 0x7) == causes && static_cast<int>(status >> 8 & 0x7f) == last_tag,
         "PERR_STATUS 0x%08x, expected causes 0x%x and tag %d", status, causes, last_tag);
  expect(env, irq & 1, "IRQ_STATUS.PERR clear after %llu dropped messages", ull(counted));
  note(env, "%d stray messages in %llu cycles, %llu lines posted, %llu R beats", strays, ull(dropped_cycles),
       ull(env.home.stats().writes), ull(axi.r_beats()));
}

// bursts of 40 IDs and then of 16 against a slow B channel: an AW that needs a chain is never
// taken while 16 other IDs have bursts outstanding, nor one past 64 bursts outstanding
TB_TEST(t_release_chain_limits, 600000) {
  start(env);
  AxiMaster& axi = env.axi;
  Rng& rng = env.rng;
  const uint64_t base = 0x49000000;
  const int ids = 40;
  const int bursts = 600;
  const int most_bursts = 64;
  axi.config().b_ready_percent = 4;
  axi.config().w_early = true;

  // B handshakes of a cycle free their chain before an AW of that cycle is judged
  std::map<int, int> outstanding;
  int open_bursts = 0;
  int most_ids = 0;
  int most_open = 0;
  std::vector<int> aw_ids;
  std::vector<int> b_ids;
  axi.aw_hooks.push_back([&](uint64_t, const WriteBurst& burst) { aw_ids.push_back(burst.aw.id); });
  axi.b_hooks.push_back([&](uint64_t, int id, int) { b_ids.push_back(id); });
  env.tickers.push_back([&](uint64_t cycle) {
    for (int id : b_ids) {
      if (--outstanding[id] == 0) outstanding.erase(id);
      open_bursts--;
    }
    b_ids.clear();
    for (int id : aw_ids) {
      int others = static_cast<int>(outstanding.size()) - static_cast<int>(outstanding.count(id));
      if (!outstanding.count(id) && others >= kNumChains) {
        env.log.error(cycle - 1, "test", "AW of ID %d, which has no chain, taken while %d other IDs hold every chain",
                      id, others);
      }
      if (open_bursts >= most_bursts) {
        env.log.error(cycle - 1, "test", "AW of ID %d taken with %d bursts outstanding", id, open_bursts);
      }
      outstanding[id]++;
      open_bursts++;
      most_ids = std::max(most_ids, static_cast<int>(outstanding.size()));
      most_open = std::max(most_open, open_bursts);
    }
    aw_ids.clear();
  });

  // the second half stays on 16 IDs, so bursts rather than chains run out
  for (int k = 0; k < bursts; k++) {
    int id = static_cast<int>(rng.below(k < bursts / 2 ? ids : kNumChains));
    uint64_t line = base + rng.below(512);
    if (rng.percent(70)) {
      axi.write(axi.make_lines(id, line, rng.range(1, 3), 0, rng));
    } else {
      axi.write(partial_write(env, id, line, 0));
    }
    if (rng.percent(20)) axi.read(read_of(id, addr_of(line), 0));
    if (k % 100 == 99) axi.config().b_ready_percent = axi.config().b_ready_percent > 50 ? 4 : 100;
    must(env.run_until([&] { return axi.queued_writes() + axi.queued_reads() < 24; }, 100000, "queue room"));
  }
  axi.config().b_ready_percent = 100;
  settle(env);
  expect(env, most_ids == kNumChains, "at most %d IDs had bursts outstanding at once, expected every chain in use",
         most_ids);
  expect(env, most_open == most_bursts, "at most %d bursts outstanding at once, expected %d", most_open, most_bursts);
  note(env, "%d bursts on %d IDs, up to %d IDs and %d bursts outstanding at once", bursts, ids, most_ids, most_open);
}

}  // namespace tb
