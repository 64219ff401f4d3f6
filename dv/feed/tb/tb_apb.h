#pragma once

#include <deque>
#include <functional>

#include "tb_ports.h"

namespace feedtb {

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint64_t cycle, uint32_t data, bool slverr)> done;
};

// two-phase requester; each access is a setup cycle and one access cycle, since o_pready is
// high in every cycle outside reset
class ApbMaster {
 public:
  explicit ApbMaster(Log& log) : log_(log) {}

  // every completed access, for the reference model
  std::function<void(uint64_t cycle, const ApbOp& op, uint32_t data, bool slverr)> observer;

  void push(ApbOp op) { queue_.push_back(std::move(op)); }
  bool idle() const { return queue_.empty(); }
  void drop() {
    queue_.clear();
    phase_ = 0;
  }

  void drive(Ports& pins, bool reset, Rng& rng);
  void sample(const Ports& pins, uint64_t cycle, bool reset);

 private:
  Log& log_;
  std::deque<ApbOp> queue_;
  int phase_ = 0;
  uint8_t strobe_ = 0;
  uint8_t protection_ = 0;
  uint32_t filler_ = 0;
};

}  // namespace feedtb
