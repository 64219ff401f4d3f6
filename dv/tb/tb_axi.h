#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>

#include "tb_events.h"
#include "tb_ports.h"


namespace tb {

struct WriteBurst {
  AwEvent aw{};
  std::vector<WEvent> beats;
  int batch = -1;
};

// byte lanes of every beat, by the AXI address rules
struct BeatLanes {
  uint64_t line;
  uint64_t lanes;
};
std::vector<BeatLanes> beat_lanes(uint64_t addr, int len, int size, int burst);

// lines touched by a burst, in address order of first touch
std::vector<uint64_t> burst_lines(uint64_t addr, int len, int size, int burst);

// when the device takes R beats
enum class RGate {
  open,
  // only once every write issued before the read's AR has its B
  earlier_writes,
  // only while no issued write waits for its B
  all_writes
};

struct AxiConfig {
  double aw_valid_percent = 100;
  double w_valid_percent = 100;
  double ar_valid_percent = 100;
  double b_ready_percent = 100;
  double r_ready_percent = 100;
  // how many bursts AW may run ahead of W (0: no limit)
  int aw_lead = 0;
  // W beats of the next burst shown before its AW, when no accepted burst has W left
  bool w_early = false;
  RGate r_gate = RGate::open;
};

class AxiMaster {
 public:
  AxiMaster(Log& log, Observer& observer, uint64_t seed);

  AxiConfig& config() { return config_; }

  void write(WriteBurst burst) { aw_queue_.push_back(std::move(burst)); }
  void read(const ArEvent& ar) { ar_queue_.push_back(ar); }

  // full-line writes and reads built from a few fields
  WriteBurst make_write(int id, uint64_t addr, int len, int size, int burst, int user, Rng& rng,
                        double hole_percent = 0, double poison_percent = 0);
  WriteBurst make_lines(int id, uint64_t line, int lines, int user, Rng& rng);

  void drive(Ports* dut, uint64_t cycle, bool reset);
  void sample(Ports* dut, uint64_t cycle, bool reset, bool reset_cycle);
  void update(uint64_t cycle);
  void reset_drop();
  void clear_queued() {
    aw_queue_.clear();
    ar_queue_.clear();
    early_ = 0;
  }

  bool idle() const;
  bool r_gate_open() const;
  size_t queued_writes() const { return aw_queue_.size(); }
  size_t queued_reads() const { return ar_queue_.size(); }
  uint64_t writes_open() const { return aw_accepted_ - b_seen_ - writes_dropped_; }
  uint64_t reads_open() const { return ar_accepted_ - r_last_seen_ - reads_dropped_; }
  uint64_t aw_accepted() const { return aw_accepted_; }
  uint64_t b_seen() const { return b_seen_; }
  uint64_t r_beats() const { return r_beats_; }
  uint64_t last_progress() const { return last_progress_; }
  uint64_t first_aw_cycle() const { return first_aw_cycle_; }
  std::string pending_summary() const;

  std::vector<std::function<void(uint64_t cycle, const WriteBurst& burst)>> aw_hooks;
  std::vector<std::function<void(uint64_t cycle, const WriteBurst& burst, size_t beat)>> w_hooks;
  std::vector<std::function<void(uint64_t cycle, int id, int resp)>> b_hooks;
  std::vector<std::function<void(uint64_t cycle, const REvent& beat)>> r_hooks;
  // W is shown only while this holds (when set)
  std::function<bool(uint64_t cycle, const WriteBurst& burst, size_t beat)> w_gate;

 private:
  struct Writing {
    WriteBurst burst;
    size_t next = 0;
  };

  Log& log_;
  Observer& observer_;
  Rng rng_;
  AxiConfig config_;

  std::deque<WriteBurst> aw_queue_;
  std::deque<Writing> w_queue_;
  std::deque<ArEvent> ar_queue_;
  size_t early_ = 0;
  bool w_early_beat_ = false;

  bool aw_shown_ = false;
  bool w_shown_ = false;
  bool ar_shown_ = false;
  bool b_ready_ = false;
  bool r_ready_ = false;

  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool ar_fire_ = false;
  bool b_fire_ = false;
  bool r_fire_ = false;
  int b_id_ = 0;
  int b_resp_ = 0;
  REvent r_event_{};

  uint64_t aw_accepted_ = 0;
  uint64_t b_seen_ = 0;
  uint64_t writes_dropped_ = 0;
  uint64_t ar_accepted_ = 0;
  uint64_t r_last_seen_ = 0;
  uint64_t reads_dropped_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t first_aw_cycle_ = 0;
  bool was_reset_cycle_ = false;

  // bursts without B by AW order, per ID and in all, and the AW count at each open read's AR
  std::map<int, std::deque<uint64_t>> b_owed_;
  std::set<uint64_t> writes_owed_;
  std::deque<uint64_t> r_owed_;
};

}  // namespace tb
