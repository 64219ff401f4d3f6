#pragma once

#include <deque>
#include <functional>

#include "tb_events.h"
#include "tb_ports.h"


namespace tb {

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  std::function<void(uint64_t cycle, uint32_t data, bool slverr)> done;
};

class ApbMaster {
 public:
  ApbMaster(Log& log, Observer& observer) : log_(log), observer_(observer) {}

  void push(ApbOp op) { queue_.push_back(std::move(op)); }
  bool idle() const { return queue_.empty(); }

  void drive(Ports* dut, uint64_t cycle, bool reset);
  void sample(Ports* dut, uint64_t cycle, bool reset, bool reset_cycle);
  void update(uint64_t cycle);
  void reset_drop() { queue_.clear(); phase_ = 0; }

 private:
  Log& log_;
  Observer& observer_;
  std::deque<ApbOp> queue_;
  int phase_ = 0;
  bool done_ = false;
  uint32_t rdata_ = 0;
  bool slverr_ = false;
};

}  // namespace tb
