#pragma once

#include <functional>
#include <vector>

#include "tb_ports.h"

namespace feedtb {

// beats of one record or request as taken from an output stream
struct Packet {
  std::vector<Beat> beats;
  std::vector<uint64_t> keeps;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  Bytes bytes() const;
};

// ready pattern and collection of one AXI4-Stream output
class StreamMonitor {
 public:
  StreamMonitor(const char* name, Log& log, uint64_t seed) : name_(name), log_(log), rng_(seed) {}

  // ready in this share of the cycles, low inside every stall
  double ready_percent = 100;
  struct Stall {
    uint64_t from;
    uint64_t to;
  };
  std::vector<Stall> stalls;
  std::function<bool(uint64_t cycle)> ready_rule;

  std::function<void(const Packet& packet)> on_packet;

  void drive(StreamOut& pins, uint64_t cycle, bool reset);
  void sample(const StreamOut& pins, uint64_t cycle, bool reset, bool reset_cycle);
  void drop();

  uint64_t stall_cycles() const { return stall_cycles_; }
  void clear_stall_cycles() { stall_cycles_ = 0; }
  uint64_t beats() const { return beats_; }
  uint64_t last_beat_cycle() const { return last_beat_cycle_; }
  bool mid_packet() const { return !current_.beats.empty(); }

 private:
  const char* name_;
  Log& log_;
  Rng rng_;
  bool held_ = false;
  StreamOut last_{};
  Packet current_;
  uint64_t stall_cycles_ = 0;
  uint64_t beats_ = 0;
  uint64_t last_beat_cycle_ = 0;
};

}  // namespace feedtb
