#include "tb_stream.h"

namespace feedtb {

Bytes Packet::bytes() const {
  Bytes out;
  for (size_t i = 0; i < beats.size(); i++) {
    for (int b = 0; b < kBeatBytes; b++) {
      if (keeps[i] >> b & 1) out.push_back(beats[i][b]);
    }
  }
  return out;
}

void StreamMonitor::drive(StreamOut& pins, uint64_t cycle, bool reset) {
  bool ready;
  if (ready_rule) {
    ready = ready_rule(cycle);
  } else {
    ready = ready_percent >= 100 || rng_.percent(ready_percent);
    for (const auto& stall : stalls) {
      if (cycle >= stall.from && cycle < stall.to) ready = false;
    }
  }
  pins.tready = reset ? static_cast<uint8_t>(rng_.below(2)) : ready;
}

void StreamMonitor::drop() {
  current_ = Packet();
  held_ = false;
}

void StreamMonitor::sample(const StreamOut& pins, uint64_t cycle, bool reset, bool reset_cycle) {
  if (reset_cycle && pins.tvalid) log_.error(cycle, name_, "tvalid high in reset");
  if (reset) {
    held_ = false;
    return;
  }

  // a beat offered and not taken must stay until taken
  if (held_) {
    if (!pins.tvalid) {
      log_.error(cycle, name_, "tvalid dropped before the beat was taken");
    } else if (pins.tdata != last_.tdata || pins.tkeep != last_.tkeep || pins.tlast != last_.tlast) {
      log_.error(cycle, name_, "beat changed before it was taken");
    }
  }
  held_ = pins.tvalid && !pins.tready;
  if (held_) {
    last_ = pins;
    stall_cycles_++;
  }
  if (!pins.tvalid || !pins.tready) return;

  if (current_.beats.empty()) current_.first_cycle = cycle;
  current_.beats.push_back(pins.tdata);
  current_.keeps.push_back(pins.tkeep);
  beats_++;
  last_beat_cycle_ = cycle;
  if (pins.tlast) {
    current_.last_cycle = cycle;
    Packet done = std::move(current_);
    current_ = Packet();
    if (on_packet) on_packet(done);
  }
}

}  // namespace feedtb
