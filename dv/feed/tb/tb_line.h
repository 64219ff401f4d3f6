#pragma once

#include <deque>
#include <functional>

#include "tb_ports.h"

namespace feedtb {

struct TxFrame {
  Bytes bytes;
  bool tuser = false;
  // earliest first beat, in wire units of 1e-5 cycle
  uint64_t not_before = 0;
  int tag = -1;
};

// one receive line: frames paced at the input contract scaled by rate_percent, or slower
class LineDriver {
 public:
  LineDriver(int line, Log& log, uint64_t seed) : line_(line), log_(log), rng_(seed) {}

  int rate_percent = 100;
  // chance of an idle cycle between two beats of a frame
  double gap_percent = 0;
  // gaps only where the frame still ends before the next frame may start
  bool gaps_in_slack = false;

  void push_feed(TxFrame frame) { feed_.push_back(std::move(frame)); }
  void push_answer(TxFrame frame) { answers_.push_back(std::move(frame)); }
  bool idle() const { return feed_.empty() && answers_.empty() && !active_; }
  size_t queued() const { return feed_.size() + answers_.size(); }
  void clear_queues() {
    feed_.clear();
    answers_.clear();
  }

  // a frame's first beat and its last beat; counted is false for a frame discarded after reset
  std::function<void(const TxFrame& frame, uint64_t cycle)> on_start;
  std::function<void(const TxFrame& frame, uint64_t cycle, bool counted)> on_end;

  std::function<void(uint64_t cycle)> on_resync;

  void drive(RxPins& pins, uint64_t cycle, bool reset);
  void reset_seen() { synced_ = false; }

  uint64_t frames_sent() const { return frames_sent_; }
  uint64_t beats_sent() const { return beats_sent_; }
  bool in_frame() const { return active_; }
  // bytes of the current frame presented so far
  size_t frame_offset() const { return active_ ? offset_ : 0; }
  uint64_t next_start_units() const { return allowed_units_; }

 private:
  void idle_pins(RxPins& pins);

  int line_;
  Log& log_;
  Rng rng_;
  std::deque<TxFrame> feed_;
  std::deque<TxFrame> answers_;
  bool active_ = false;
  TxFrame current_;
  size_t offset_ = 0;
  uint64_t allowed_units_ = 0;
  bool synced_ = true;
  uint64_t frames_sent_ = 0;
  uint64_t beats_sent_ = 0;
};

}  // namespace feedtb
