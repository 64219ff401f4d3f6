#include "tb_line.h"

#include <algorithm>

namespace feedtb {

void LineDriver::idle_pins(RxPins& pins) {
  // the block must qualify every field with tvalid, so idle fields carry noise
  pins.tvalid = 0;
  uint64_t noise = rng_.next();
  for (int i = 0; i < kBeatBytes; i += 8) {
    for (int j = 0; j < 8; j++) pins.tdata[i + j] = static_cast<uint8_t>(noise >> (8 * j));
    noise = noise * 0x9e3779b97f4a7c15ull + 0x7f4a7c15ull;
  }
  pins.tkeep = rng_.next();
  pins.tlast = noise & 1;
  pins.tuser = (noise >> 1) & 1;
}

void LineDriver::drive(RxPins& pins, uint64_t cycle, bool reset) {
  uint64_t now = cycle * kWireUnit;
  if (!active_) {
    std::deque<TxFrame>* source = nullptr;
    if (!feed_.empty()) source = &feed_;
    if (!answers_.empty() && (!source || answers_.front().not_before < source->front().not_before))
      source = &answers_;
    uint64_t earliest = source ? std::max(allowed_units_, source->front().not_before) : 0;
    if (!source || now < earliest) {
      idle_pins(pins);
      return;
    }
    current_ = std::move(source->front());
    source->pop_front();
    if (current_.bytes.empty()) current_.bytes.resize(1);
    active_ = true;
    offset_ = 0;

    // the next frame may start one wire time later; lateness beyond a cycle is not made up
    uint64_t scaled = wire_units(current_.bytes.size()) * 100 / static_cast<uint64_t>(rate_percent);
    uint64_t base = std::max({allowed_units_, current_.not_before, now >= kWireUnit ? now - kWireUnit : 0});
    allowed_units_ = base + scaled;
    frames_sent_++;
    if (on_start) on_start(current_, cycle);
  } else if (gap_percent > 0 && offset_ > 0) {
    size_t left = (current_.bytes.size() - offset_ + kBeatBytes - 1) / kBeatBytes;
    bool room = !gaps_in_slack || (cycle + left + 1) * kWireUnit <= allowed_units_;
    if (room && rng_.percent(gap_percent)) {
      idle_pins(pins);
      return;
    }
  }

  size_t size = current_.bytes.size();
  size_t take = std::min<size_t>(kBeatBytes, size - offset_);
  bool last = offset_ + take == size;
  idle_pins(pins);
  pins.tvalid = 1;
  std::copy(current_.bytes.begin() + static_cast<long>(offset_),
            current_.bytes.begin() + static_cast<long>(offset_ + take), pins.tdata.begin());
  pins.tkeep = take == kBeatBytes ? ~0ull : (1ull << take) - 1;
  pins.tlast = last;
  pins.tuser = last && current_.tuser;
  offset_ += take;
  beats_sent_++;

  // mirror of the block's resynchronisation after reset
  bool counted = false;
  if (!reset) {
    if (!synced_) {
      if (last) {
        synced_ = true;
        if (on_resync) on_resync(cycle);
      }
    } else {
      counted = last;
    }
  }
  if (last) {
    active_ = false;
    if (on_end) on_end(current_, cycle, counted);
  }
}

}  // namespace feedtb
