#include "tb_axi.h"


namespace tb {

std::vector<BeatLanes> beat_lanes(uint64_t addr, int len, int size, int burst) {
  std::vector<BeatLanes> beats;
  uint64_t bytes = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t wrap_bytes = bytes * static_cast<uint64_t>(len + 1);
  uint64_t lower = addr & ~(wrap_bytes - 1);
  uint64_t upper = lower + wrap_bytes;
  for (int n = 0; n <= len; n++) {
    uint64_t start;
    uint64_t end;
    if (n == 0 || burst == kBurstFixed) {
      start = addr;
      end = aligned + bytes;
    } else {
      start = aligned + static_cast<uint64_t>(n) * bytes;
      if (burst == kBurstWrap) {
        start = addr + static_cast<uint64_t>(n) * bytes;
        if (start >= upper) start -= wrap_bytes;
      }
      end = start + bytes;
    }
    uint64_t lanes = 0;
    for (uint64_t a = start; a < end; a++) lanes |= 1ull << (a & (kLineBytes - 1));
    beats.push_back({line_of(start), lanes});
  }
  return beats;
}

std::vector<uint64_t> burst_lines(uint64_t addr, int len, int size, int burst) {
  std::vector<uint64_t> lines;
  for (const auto& beat : beat_lanes(addr, len, size, burst)) {
    bool seen = false;
    for (uint64_t line : lines) seen = seen || line == beat.line;
    if (!seen) lines.push_back(beat.line);
  }
  return lines;
}

AxiMaster::AxiMaster(Log& log, Observer& observer, uint64_t seed) : log_(log), observer_(observer), rng_(seed) {}

WriteBurst AxiMaster::make_write(int id, uint64_t addr, int len, int size, int burst, int user, Rng& rng,
                                 double hole_percent, double poison_percent) {
  WriteBurst out;
  out.aw = AwEvent{id, addr, len, size, burst, user, false};
  auto lanes = beat_lanes(addr, len, size, burst);
  for (int n = 0; n <= len; n++) {
    WEvent beat{};
    rng.fill(beat.data);
    beat.strb = lanes[n].lanes;
    if (hole_percent > 0) {
      for (int i = 0; i < kLineBytes; i++) {
        if ((beat.strb >> i & 1) && rng.percent(hole_percent)) beat.strb &= ~(1ull << i);
      }
    }
    beat.last = n == len;
    beat.poison = poison_percent > 0 && rng.percent(poison_percent);
    out.beats.push_back(beat);
  }
  return out;
}

WriteBurst AxiMaster::make_lines(int id, uint64_t line, int lines, int user, Rng& rng) {
  return make_write(id, addr_of(line), lines - 1, 6, kBurstIncr, user, rng);
}

void AxiMaster::drive(Ports* dut, uint64_t cycle, bool reset) {
  if (reset) {
    aw_shown_ = w_shown_ = ar_shown_ = false;
    b_ready_ = r_ready_ = false;
  } else {
    bool lead_ok = config_.aw_lead == 0 || w_queue_.size() < static_cast<size_t>(config_.aw_lead);
    if (!aw_shown_ && !aw_queue_.empty() && lead_ok) aw_shown_ = rng_.percent(config_.aw_valid_percent);
    if (!w_shown_ && !w_queue_.empty()) {
      const Writing& writing = w_queue_.front();
      bool open = !w_gate || w_gate(cycle, writing.burst, writing.next);
      w_shown_ = open && rng_.percent(config_.w_valid_percent);
      w_early_beat_ = false;
    } else if (!w_shown_ && config_.w_early && !aw_queue_.empty() && early_ < aw_queue_.front().beats.size()) {
      w_shown_ = rng_.percent(config_.w_valid_percent);
      w_early_beat_ = true;
    }
    if (!ar_shown_ && !ar_queue_.empty()) ar_shown_ = rng_.percent(config_.ar_valid_percent);
    b_ready_ = rng_.percent(config_.b_ready_percent);
    r_ready_ = rng_.percent(config_.r_ready_percent) && r_gate_open();
  }

  dut->i_awvalid = aw_shown_;
  if (aw_shown_) {
    const AwEvent& aw = aw_queue_.front().aw;
    dut->i_awid = aw.id;
    dut->i_awaddr = aw.addr;
    dut->i_awlen = aw.len;
    dut->i_awsize = aw.size;
    dut->i_awburst = aw.burst;
    dut->i_awlock = aw.lock;
    dut->i_awuser = aw.user;
  }
  dut->i_awcache = 0;
  dut->i_awprot = 0;
  dut->i_awqos = 0;
  dut->i_awregion = 0;

  dut->i_wvalid = w_shown_;
  if (w_shown_) {
    const WEvent& beat = w_early_beat_ ? aw_queue_.front().beats[early_] : w_queue_.front().burst.beats[w_queue_.front().next];
    put_line(dut->i_wdata, beat.data);
    dut->i_wstrb = beat.strb;
    dut->i_wlast = beat.last;
    dut->i_wuser = beat.poison;
  }

  dut->i_arvalid = ar_shown_;
  if (ar_shown_) {
    const ArEvent& ar = ar_queue_.front();
    dut->i_arid = ar.id;
    dut->i_araddr = ar.addr;
    dut->i_arlen = ar.len;
    dut->i_arsize = ar.size;
    dut->i_arburst = ar.burst;
    dut->i_arlock = ar.lock;
  }
  dut->i_arcache = 0;
  dut->i_arprot = 0;
  dut->i_arqos = 0;
  dut->i_arregion = 0;

  dut->i_bready = b_ready_;
  dut->i_rready = r_ready_;
}

void AxiMaster::sample(Ports* dut, uint64_t cycle, bool reset, bool reset_cycle) {
  aw_fire_ = w_fire_ = ar_fire_ = b_fire_ = r_fire_ = false;
  if (reset_cycle) {
    if (dut->o_awready || dut->o_wready || dut->o_arready) {
      log_.error(cycle, "axi", "ready in a reset cycle (aw %d w %d ar %d)", dut->o_awready, dut->o_wready,
                 dut->o_arready);
    }
    if (dut->o_bvalid || dut->o_rvalid) log_.error(cycle, "axi", "B or R valid in a reset cycle");
  } else if (was_reset_cycle_ && (!dut->o_awready || !dut->o_arready)) {
    log_.error(cycle, "axi", "AW or AR not ready in the first cycle after reset (aw %d ar %d)", dut->o_awready,
               dut->o_arready);
  }
  was_reset_cycle_ = reset_cycle;
  if (reset || reset_cycle) return;
  aw_fire_ = aw_shown_ && dut->o_awready;
  w_fire_ = w_shown_ && dut->o_wready;
  ar_fire_ = ar_shown_ && dut->o_arready;
  b_fire_ = b_ready_ && dut->o_bvalid;
  r_fire_ = r_ready_ && dut->o_rvalid;
  if (b_fire_) {
    b_id_ = dut->o_bid;
    b_resp_ = dut->o_bresp;
  }
  if (r_fire_) {
    r_event_.id = dut->o_rid;
    r_event_.data = get_line(dut->o_rdata);
    r_event_.resp = dut->o_rresp;
    r_event_.last = dut->o_rlast;
  }
}

void AxiMaster::update(uint64_t cycle) {
  if (w_fire_ && w_early_beat_) {
    w_shown_ = false;
    const WriteBurst& burst = aw_queue_.front();
    observer_.w(cycle, burst.beats[early_]);
    for (auto& hook : w_hooks) hook(cycle, burst, early_);
    early_++;
    last_progress_ = cycle;
  } else if (w_fire_) {
    w_shown_ = false;
    Writing& writing = w_queue_.front();
    const WEvent& beat = writing.burst.beats[writing.next];
    observer_.w(cycle, beat);
    for (auto& hook : w_hooks) hook(cycle, writing.burst, writing.next);
    writing.next++;
    if (writing.next == writing.burst.beats.size()) w_queue_.pop_front();
    last_progress_ = cycle;
  }
  if (aw_fire_) {
    aw_shown_ = false;
    WriteBurst burst = std::move(aw_queue_.front());
    aw_queue_.pop_front();
    observer_.aw(cycle, burst.aw);
    if (!first_aw_cycle_) first_aw_cycle_ = cycle;
    b_owed_[burst.aw.id].push_back(aw_accepted_);
    writes_owed_.insert(aw_accepted_);
    aw_accepted_++;
    for (auto& hook : aw_hooks) hook(cycle, burst);
    w_queue_.push_back(Writing{std::move(burst), early_});
    early_ = 0;
    if (w_queue_.back().next == w_queue_.back().burst.beats.size()) w_queue_.pop_back();
    // a beat shown ahead of this AW stays shown as a beat of an accepted burst
    if (w_shown_ && w_early_beat_) w_early_beat_ = false;
    last_progress_ = cycle;
  }
  if (ar_fire_) {
    ar_shown_ = false;
    observer_.ar(cycle, ar_queue_.front());
    ar_queue_.pop_front();
    r_owed_.push_back(aw_accepted_);
    ar_accepted_++;
    last_progress_ = cycle;
  }
  if (b_fire_) {
    observer_.b(cycle, b_id_, b_resp_);
    b_seen_++;
    auto owed = b_owed_.find(b_id_);
    if (owed != b_owed_.end() && !owed->second.empty()) {
      writes_owed_.erase(owed->second.front());
      owed->second.pop_front();
    }
    if (b_seen_ + writes_dropped_ > aw_accepted_) log_.error(cycle, "axi", "B for id %d with no write open", b_id_);
    for (auto& hook : b_hooks) hook(cycle, b_id_, b_resp_);
    last_progress_ = cycle;
  }
  if (r_fire_) {
    observer_.r(cycle, r_event_);
    r_beats_++;
    if (r_event_.last) r_last_seen_++;
    if (r_event_.last && !r_owed_.empty()) r_owed_.pop_front();
    if (r_last_seen_ + reads_dropped_ > ar_accepted_) log_.error(cycle, "axi", "R for id %d with no read open", r_event_.id);
    for (auto& hook : r_hooks) hook(cycle, r_event_);
    last_progress_ = cycle;
  }
}

void AxiMaster::reset_drop() {
  w_queue_.clear();
  if (early_ && !aw_queue_.empty()) aw_queue_.pop_front();
  early_ = 0;
  writes_dropped_ = aw_accepted_ - b_seen_;
  reads_dropped_ = ar_accepted_ - r_last_seen_;
  b_owed_.clear();
  writes_owed_.clear();
  r_owed_.clear();
  aw_shown_ = w_shown_ = ar_shown_ = false;
}

// R beats follow AR order, so the gate looks at the oldest open read only
bool AxiMaster::r_gate_open() const {
  switch (config_.r_gate) {
    case RGate::open:
      return true;
    case RGate::earlier_writes:
      return r_owed_.empty() || writes_owed_.empty() || *writes_owed_.begin() >= r_owed_.front();
    case RGate::all_writes:
      return writes_owed_.empty();
  }
  return true;
}

bool AxiMaster::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && ar_queue_.empty() && writes_open() == 0 && reads_open() == 0;
}

std::string AxiMaster::pending_summary() const {
  char text[256];
  snprintf(text, sizeof(text), "AW queued %zu, W bursts open %zu, AR queued %zu, B open %llu, R open %llu",
           aw_queue_.size(), w_queue_.size(), ar_queue_.size(), static_cast<unsigned long long>(writes_open()),
           static_cast<unsigned long long>(reads_open()));
  return text;
}

}  // namespace tb
