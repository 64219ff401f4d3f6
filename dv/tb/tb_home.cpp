#include "tb_home.h"

#include <algorithm>


namespace tb {

namespace {

uint64_t mix(uint64_t hash, uint64_t value) {
  hash ^= value + 0x9e3779b97f4a7c15ull + (hash << 6) + (hash >> 2);
  return hash;
}

}  // namespace

Home::Home(Log& log, Observer& observer, uint64_t seed)
    : log_(log), observer_(observer), rng_(seed), caches_(kNumCores) {
  for (int tag = 255; tag >= 0; tag--) free_snoop_tags_.push_back(tag);
}

const Line& Home::memory(uint64_t line) {
  auto it = memory_.find(line);
  if (it == memory_.end()) it = memory_.emplace(line, initial_line(line)).first;
  return it->second;
}

bool Home::poisoned(uint64_t line) {
  auto it = poison_.find(line);
  return it != poison_.end() && it->second;
}

void Home::preload(uint64_t line, const Line& data, bool poison) {
  memory_[line] = data;
  poison_[line] = poison;
  preloaded_[line] = {data, poison};
}

void Home::initial(uint64_t line, Line& data, bool& poison) const {
  auto it = preloaded_.find(line);
  if (it != preloaded_.end()) {
    data = it->second.first;
    poison = it->second.second;
  } else {
    data = initial_line(line);
    poison = false;
  }
}

void Home::set_poison(uint64_t line, bool poison) {
  preload(line, memory(line), poison);
}

bool Home::core_holds(int core, uint64_t line, Line* data) const {
  const auto& cache = caches_[core & (kNumCores - 1)];
  auto it = cache.find(line);
  if (it == cache.end()) return false;
  if (data) *data = it->second;
  return true;
}

std::vector<uint64_t> Home::touched_lines() const {
  std::vector<uint64_t> lines;
  lines.reserve(memory_.size());
  for (const auto& entry : memory_) lines.push_back(entry.first);
  std::sort(lines.begin(), lines.end());
  return lines;
}

Home::Dir& Home::dir(uint64_t line) { return dir_[line]; }

bool Home::bridge_owns(uint64_t line) const {
  auto it = dir_.find(line);
  return it != dir_.end() && it->second.owner == Owner::Bridge;
}

// agent side

void Home::agent_read(int agent, uint64_t line, AgentDone done) {
  Txn txn;
  txn.kind = Kind::AgentRead;
  txn.agent = agent;
  txn.done = std::move(done);
  dir(line).queue.push_back(std::move(txn));
  activate(line);
}

void Home::agent_own(int agent, uint64_t line, uint64_t mask, const Line& data, AgentDone done) {
  Txn txn;
  txn.kind = Kind::AgentOwn;
  txn.agent = agent;
  txn.mask = mask;
  txn.data = data;
  txn.done = std::move(done);
  dir(line).queue.push_back(std::move(txn));
  activate(line);
}

void Home::snoop_spurious(uint64_t line) {
  Dir& d = dir(line);
  if (d.busy || !d.queue.empty() || d.owner == Owner::Bridge || d.request_waiting || d.snoop_open) return;
  if (free_snoop_tags_.empty()) return;
  open_snoop(line, d, true);
}

void Home::inject(int op, int tag, uint64_t line, bool poison) {
  Outbound out{};
  out.due = 0;
  out.order = order_++;
  out.op = op;
  out.tag = tag;
  out.line = line;
  out.poison = poison;
  out.injected = true;
  out.data = memory(line);
  if (op == kReqOwn) {
    grants_.push(out);
  } else {
    read_data_.push(out);
  }
}

// line state

void Home::invalidate_sharers(uint64_t line, Dir& d) {
  for (int core = 0; core < kNumCores; core++) {
    if (d.sharers & (1ull << core)) caches_[core].erase(line);
  }
  d.sharers = 0;
}

void Home::open_snoop(uint64_t line, Dir& d, bool spurious) {
  int tag = free_snoop_tags_.back();
  free_snoop_tags_.pop_back();
  Snoop snoop;
  snoop.tag = tag;
  snoop.line = line;
  snoop_queue_.push_back(snoop);
  snoops_open_[tag] = snoop;
  d.snoop_open = true;
  d.snoop_spurious = spurious;
  d.snoop_tag = tag;
  d.write_seen = false;
  d.wb_pend_wait = false;
  stats_.snoops++;
}

void Home::snoop_done(uint64_t line, Dir& d) {
  bool spurious = d.snoop_spurious;
  d.snoop_open = false;
  d.snoop_spurious = false;
  d.snoop_tag = -1;
  d.write_seen = false;
  d.wb_pend_wait = false;
  if (!spurious && d.busy) d.phase = Phase::Start;
  activate(line);
}

void Home::finish_agent(uint64_t line, Dir& d, uint64_t cycle) {
  Txn& txn = d.current;
  if (txn.kind == Kind::AgentRead) {
    const Line data = memory(line);
    bool poison = poisoned(line);
    d.sharers |= 1ull << txn.agent;
    caches_[txn.agent][line] = data;
    observer_.agent_read(cycle, txn.agent, line, data, poison);
    if (txn.done) txn.done(cycle, data, poison);
  } else {
    for (int core = 0; core < kNumCores; core++) {
      if ((d.sharers & (1ull << core)) && core != txn.agent) caches_[core].erase(line);
    }
    d.sharers &= 1ull << txn.agent;
    d.owner = Owner::Agent;
    d.agent = txn.agent;
    d.agent_release = cycle + config_.agent_hold;
    Line data = memory(line);
    if (txn.mask) {
      for (int i = 0; i < kLineBytes; i++) {
        if (txn.mask & (1ull << i)) data[i] = txn.data[i];
      }
      memory_[line] = data;
      if (txn.mask == kFullMask) poison_[line] = false;
      observer_.agent_write(cycle, txn.agent, line, txn.mask, txn.data);
    }
    if (core_holds(txn.agent, line)) caches_[txn.agent][line] = data;
    if (txn.done) txn.done(cycle, data, poisoned(line));
  }
  d.busy = false;
}

// returns true when the current transaction is finished
bool Home::start(uint64_t line, Dir& d, uint64_t cycle) {
  Txn& txn = d.current;
  if (d.phase == Phase::Snoop || d.phase == Phase::Grant) return false;
  if (d.phase == Phase::Recall) {
    if (cycle < d.ready_at) return false;
    d.owner = Owner::None;
    d.phase = Phase::Start;
  }

  bool bridge_txn = txn.kind == Kind::BridgeOwn || txn.kind == Kind::BridgeOwnData || txn.kind == Kind::BridgeRead;
  if (d.owner == Owner::Agent && (bridge_txn || d.agent != txn.agent)) {
    d.phase = Phase::Recall;
    d.ready_at = cycle + config_.recall_latency;
    return false;
  }

  switch (txn.kind) {
    case Kind::BridgeOwn:
    case Kind::BridgeOwnData: {
      bool upgrade = d.owner == Owner::Bridge;
      if (upgrade && txn.kind == Kind::BridgeOwn) {
        log_.error(cycle, "home", "OWN (tag %d) for line 0x%llx that the bridge holds", txn.tag,
                   static_cast<unsigned long long>(line));
        d.request_waiting = false;
        tracker_waiting_.erase(txn.tag);
        d.busy = false;
        return true;
      }
      if (!upgrade) invalidate_sharers(line, d);
      Outbound out{};
      out.due = std::max(cycle, txn.accepted + static_cast<uint64_t>(config_.grant_latency));
      out.order = order_++;
      out.op = txn.kind == Kind::BridgeOwn ? kReqOwn : kReqOwnD;
      out.tag = txn.tag;
      out.line = line;
      if (txn.kind == Kind::BridgeOwn) {
        grants_.push(out);
      } else {
        read_data_.push(out);
      }
      d.phase = Phase::Grant;
      return false;
    }
    case Kind::BridgeRead: {
      if (d.owner == Owner::Bridge) {
        open_snoop(line, d, false);
        d.phase = Phase::Snoop;
        return false;
      }
      Outbound out{};
      out.due = std::max(cycle, txn.accepted + static_cast<uint64_t>(config_.read_latency));
      out.order = order_++;
      out.op = kReqRdOnce;
      out.tag = txn.tag;
      out.line = line;
      out.data = memory(line);
      out.poison = poisoned(line);
      observer_.home_read(cycle, line, out.data, out.poison);
      read_data_.push(out);
      d.busy = false;
      return true;
    }
    case Kind::AgentRead:
    case Kind::AgentOwn:
      if (d.owner == Owner::Bridge) {
        open_snoop(line, d, false);
        d.phase = Phase::Snoop;
        return false;
      }
      finish_agent(line, d, cycle);
      return true;
  }
  return false;
}

void Home::advance(uint64_t line, Dir& d, uint64_t cycle) {
  for (;;) {
    if (d.owner == Owner::Agent && cycle >= d.agent_release && !d.busy) d.owner = Owner::None;
    if (!d.busy) {
      if (d.queue.empty() || d.snoop_open) {
        if (d.queue.empty() && d.owner != Owner::Agent && !d.snoop_open) active_.erase(line);
        return;
      }
      d.current = std::move(d.queue.front());
      d.queue.pop_front();
      d.busy = true;
      d.phase = Phase::Start;
    }
    if (!start(line, d, cycle)) return;
  }
}

void Home::present_grant(const Outbound& out, uint64_t cycle) {
  if (out.injected) return;
  Dir& d = dir(out.line);
  if (out.op == kReqRdOnce) return;
  d.owner = Owner::Bridge;
  d.owner_tag = out.tag;
  d.grant_cycle = cycle;
  d.request_waiting = false;
  d.upgrade_waiting = false;
  d.busy = false;
  d.phase = Phase::Start;
  activate(out.line);
}

// channel handling

bool Home::ready(double percent, const std::vector<HoldOff>& holds, uint64_t cycle) {
  for (const auto& hold : holds) {
    if (cycle >= hold.start && cycle < hold.start + hold.cycles) return false;
  }
  return percent >= 100 || rng_.percent(percent);
}

void Home::drive(Ports* dut, uint64_t cycle, bool reset) {
  bool quiet_port = reset;

  // the bridge's transactions are dropped before any line is served in the first cycle of
  // reset, or an RD_ONCE queued behind another transaction of its line would be answered for a
  // read that reset has already dropped
  if (reset && !in_reset_) {
    bridge_reset();
    in_reset_ = true;
  }

  if (!quiet_port) {
    if (!rsp_busy_ && !grants_.empty() && grants_.top().due <= cycle) {
      rsp_out_ = grants_.top();
      grants_.pop();
      rsp_busy_ = true;
      present_grant(rsp_out_, cycle);
    }
    if (!rdd_busy_ && !read_data_.empty() && read_data_.top().due <= cycle) {
      rdd_out_ = read_data_.top();
      read_data_.pop();
      rdd_busy_ = true;
      if (rdd_out_.op == kReqOwnD && !rdd_out_.injected) {
        rdd_out_.data = memory(rdd_out_.line);
        rdd_out_.poison = poisoned(rdd_out_.line);
      }
      present_grant(rdd_out_, cycle);
    }
  }

  std::vector<uint64_t> lines(active_.begin(), active_.end());
  for (uint64_t line : lines) advance(line, dir(line), cycle);

  if (!quiet_port && config_.spurious_snoop_percent > 0 && !recent_lines_.empty() &&
      rng_.percent(config_.spurious_snoop_percent)) {
    snoop_spurious(recent_lines_[rng_.below(recent_lines_.size())] + rng_.below(3));
  }

  if (!quiet_port && !snp_busy_ && !snoop_queue_.empty()) {
    snp_out_ = snoop_queue_.front();
    snoop_queue_.pop_front();
    snp_busy_ = true;
    Dir& d = dir(snp_out_.line);
    if (!d.snoop_spurious && d.grant_cycle == cycle) stats_.same_cycle_snoops++;
  }

  req_ready_ = !quiet_port && ready(config_.req_ready_percent, config_.req_hold, cycle);
  wd_ready_ = !quiet_port && ready(config_.wd_ready_percent, config_.wd_hold, cycle);
  sr_ready_ = !quiet_port && ready(config_.sr_ready_percent, config_.sr_hold, cycle);
  if (!sr_ready_) sr_ready_low_ = cycle;
  if (!sr_ready_ && !quiet_port) sr_ever_held_ = true;

  dut->i_hp_req_ready = req_ready_;
  dut->i_hp_wd_ready = wd_ready_;
  dut->i_hp_sr_ready = sr_ready_;

  dut->i_hp_rsp_valid = rsp_busy_ && !quiet_port;
  dut->i_hp_rsp_tag = rsp_out_.tag;

  dut->i_hp_rd_valid = rdd_busy_ && !quiet_port;
  dut->i_hp_rd_op = rdd_out_.op == kReqRdOnce ? kRddRdData : kRddGrantD;
  dut->i_hp_rd_tag = rdd_out_.tag;
  dut->i_hp_rd_poison = rdd_out_.poison;
  put_line(dut->i_hp_rd_data, rdd_out_.data);

  dut->i_hp_snp_valid = snp_busy_ && !quiet_port;
  dut->i_hp_snp_tag = snp_out_.tag;
  dut->i_hp_snp_addr = snp_out_.line;
}

void Home::check_stable(Held& held, bool valid, bool handshake, uint64_t signature, uint64_t cycle,
                        const char* channel) {
  if (held.valid) {
    if (!valid) {
      log_.error(cycle, "home", "%s valid dropped before its handshake", channel);
    } else if (signature != held.signature) {
      log_.error(cycle, "home", "%s changed while valid and not ready", channel);
    }
  }
  if (valid && !held.valid) held.first = cycle;
  held.valid = valid && !handshake;
  held.signature = signature;
}

void Home::sample(Ports* dut, uint64_t cycle, bool reset, bool reset_cycle) {
  bool active = dut->o_hp_active;
  req_fire_ = wd_fire_ = sr_fire_ = snp_fire_ = rsp_fire_ = rdd_fire_ = false;

  if (reset_cycle) {
    if (active || dut->o_hp_req_valid || dut->o_hp_wd_valid || dut->o_hp_sr_valid) {
      log_.error(cycle, "home", "in a reset cycle: active %d, req valid %d, wd valid %d, sr valid %d", active,
                 dut->o_hp_req_valid, dut->o_hp_wd_valid, dut->o_hp_sr_valid);
    }
    if (dut->o_hp_snp_ready || dut->o_hp_rsp_ready || dut->o_hp_rd_ready) {
      log_.error(cycle, "home", "host port ready in a reset cycle (snp %d rsp %d rd %d)", dut->o_hp_snp_ready,
                 dut->o_hp_rsp_ready, dut->o_hp_rd_ready);
    }
  } else if (was_reset_cycle_) {
    if (!active || !dut->o_hp_snp_ready || !dut->o_hp_rsp_ready || !dut->o_hp_rd_ready) {
      log_.error(cycle, "home", "first cycle after reset: active %d, snp ready %d, rsp ready %d, rd ready %d",
                 active, dut->o_hp_snp_ready, dut->o_hp_rsp_ready, dut->o_hp_rd_ready);
    }
  }
  was_reset_cycle_ = reset_cycle;

  if (reset || reset_cycle || !active) {
    if (!in_reset_) bridge_reset();
    in_reset_ = true;
    if (!reset && !reset_cycle) log_.error(cycle, "home", "o_hp_active low outside reset");
    req_held_ = Held();
    wd_held_ = Held();
    sr_held_ = Held();
    return;
  }
  in_reset_ = false;

  if (!sr_ever_held_ && !dut->o_hp_snp_ready) {
    log_.error(cycle, "home", "o_hp_snp_ready low outside reset while every response was taken at once");
  }

  // request
  bool req_valid = dut->o_hp_req_valid;
  req_fire_ = req_valid && req_ready_;
  uint64_t req_sig = mix(mix(dut->o_hp_req_op, dut->o_hp_req_tag), dut->o_hp_req_addr);
  check_stable(req_held_, req_valid, req_fire_, req_sig, cycle, "request");
  if (req_valid) {
    req_event_.op = dut->o_hp_req_op;
    req_event_.tag = dut->o_hp_req_tag;
    req_event_.line = dut->o_hp_req_addr;
    req_first_ = req_held_.first;
  }

  // write data
  bool wd_valid = dut->o_hp_wd_valid;
  wd_fire_ = wd_valid && wd_ready_;
  if (wd_valid) {
    wd_event_.op = dut->o_hp_wd_op;
    wd_event_.tag = dut->o_hp_wd_tag;
    wd_event_.line = dut->o_hp_wd_addr;
    wd_event_.be = dut->o_hp_wd_be;
    wd_event_.core = dut->o_hp_wd_core;
    wd_event_.poison = dut->o_hp_wd_poison;
    wd_event_.data = get_line(dut->o_hp_wd_data);
  }
  uint64_t wd_sig = 0;
  if (wd_valid) {
    wd_sig = mix(mix(mix(wd_event_.op, wd_event_.tag), wd_event_.line), wd_event_.be);
    wd_sig = mix(mix(wd_sig, wd_event_.poison), wd_event_.core);
    for (int i = 0; i < kLineBytes; i += 8) {
      uint64_t word = 0;
      for (int j = 0; j < 8; j++) word |= static_cast<uint64_t>(wd_event_.data[i + j]) << (8 * j);
      wd_sig = mix(wd_sig, word);
    }
  }
  check_stable(wd_held_, wd_valid, wd_fire_, wd_sig, cycle, "write data");

  // snoop response
  bool sr_valid = dut->o_hp_sr_valid;
  sr_fire_ = sr_valid && sr_ready_;
  if (sr_valid) {
    sr_event_.op = dut->o_hp_sr_op;
    sr_event_.tag = dut->o_hp_sr_tag;
    sr_event_.poison = dut->o_hp_sr_poison;
    sr_event_.data = get_line(dut->o_hp_sr_data);
  }
  uint64_t sr_sig = sr_valid ? mix(mix(sr_event_.op, sr_event_.tag), sr_event_.poison) : 0;
  check_stable(sr_held_, sr_valid, sr_fire_, sr_sig, cycle, "snoop response");
  sr_first_ = sr_held_.first;

  // inbound channels
  snp_fire_ = snp_busy_ && dut->o_hp_snp_ready;
  rsp_fire_ = rsp_busy_ && dut->o_hp_rsp_ready;
  rdd_fire_ = rdd_busy_ && dut->o_hp_rd_ready;
  if (rsp_busy_ && !dut->o_hp_rsp_ready) log_.error(cycle, "home", "o_hp_rsp_ready low outside reset");
  if (rdd_busy_ && !dut->o_hp_rd_ready) log_.error(cycle, "home", "o_hp_rd_ready low outside reset");
}

void Home::update(uint64_t cycle) {
  if (in_reset_) return;
  if (rsp_fire_) {
    rsp_busy_ = false;
    if (!rsp_out_.injected) {
      tracker_waiting_.erase(rsp_out_.tag);
      stats_.grants++;
      max_grant_latency_ = std::max(max_grant_latency_, static_cast<int>(cycle - request_cycle_[rsp_out_.tag]));
      for (auto& hook : grant_hooks) hook(cycle, rsp_out_.line, rsp_out_.tag, kReqOwn);
    }
    observer_.grant(cycle, rsp_out_.tag);
    last_progress_ = cycle;
  }
  if (rdd_fire_) {
    rdd_busy_ = false;
    RddEvent event;
    event.op = rdd_out_.op == kReqRdOnce ? kRddRdData : kRddGrantD;
    event.tag = rdd_out_.tag;
    event.poison = rdd_out_.poison;
    event.data = rdd_out_.data;
    if (!rdd_out_.injected) {
      if (event.op == kRddRdData) {
        read_waiting_.erase(rdd_out_.tag);
        stats_.rd_data++;
        for (auto& hook : read_data_hooks) hook(cycle, rdd_out_.line, rdd_out_.tag);
      } else {
        tracker_waiting_.erase(rdd_out_.tag);
        stats_.grants_d++;
        max_grant_latency_ = std::max(max_grant_latency_, static_cast<int>(cycle - request_cycle_[rdd_out_.tag]));
        for (auto& hook : grant_hooks) hook(cycle, rdd_out_.line, rdd_out_.tag, kReqOwnD);
      }
    }
    observer_.rdd(cycle, event, rdd_out_.line);
    last_progress_ = cycle;
  }
  if (snp_fire_) {
    snp_busy_ = false;
    auto it = snoops_open_.find(snp_out_.tag);
    if (it != snoops_open_.end()) {
      it->second.handshake = cycle;
      it->second.taken = true;
    }
    snoop_order_.push_back(snp_out_.tag);
    for (auto& hook : snoop_hooks) hook(cycle, snp_out_.line, snp_out_.tag);
    observer_.snp(cycle, snp_out_.tag, snp_out_.line);
    last_progress_ = cycle;
  }
  if (req_fire_) {
    accept_request(req_event_, cycle, req_first_);
    last_progress_ = cycle;
  }
  if (wd_fire_) {
    accept_write(wd_event_, cycle);
    last_progress_ = cycle;
  }
  if (sr_fire_) {
    accept_answer(sr_event_, cycle, sr_first_);
    last_progress_ = cycle;
  }
}

void Home::accept_request(const ReqEvent& event, uint64_t cycle, uint64_t first) {
  stats_.requests++;
  observer_.req(cycle, event);
  for (auto& hook : request_hooks) hook(cycle, event);
  if (event.op != kReqRdOnce) request_cycle_[event.tag] = cycle;
  Dir& d = dir(event.line);
  recent_lines_.push_back(event.line);
  if (recent_lines_.size() > 512) recent_lines_.erase(recent_lines_.begin(), recent_lines_.begin() + 256);

  Txn txn;
  txn.tag = event.tag;
  txn.accepted = cycle;
  if (event.op == kReqRdOnce) {
    if (event.tag >= kNumReadEntries) {
      log_.error(cycle, "home", "RD_ONCE tag %d beyond the read entries", event.tag);
    }
    if (!read_waiting_.insert(event.tag).second) {
      log_.error(cycle, "home", "RD_ONCE with tag %d already waiting", event.tag);
    }
    txn.kind = Kind::BridgeRead;
    d.queue.push_back(std::move(txn));
    activate(event.line);
    return;
  }
  if (event.op != kReqOwn && event.op != kReqOwnD) {
    log_.error(cycle, "home", "request with unknown opcode %d", event.op);
    return;
  }
  if (!tracker_waiting_.insert(event.tag).second) {
    log_.error(cycle, "home", "%s from tracker %d that already waits for a grant", req_name(event.op), event.tag);
  }
  if (d.request_waiting) {
    log_.error(cycle, "home", "second ownership request for line 0x%llx (tag %d)",
               static_cast<unsigned long long>(event.line), event.tag);
  }
  if (d.owner == Owner::Bridge && !d.snoop_open) {
    if (event.op == kReqOwn) {
      log_.error(cycle, "home", "OWN from tracker %d for line 0x%llx that the bridge holds", event.tag,
                 static_cast<unsigned long long>(event.line));
    } else if (event.tag != d.owner_tag) {
      log_.error(cycle, "home", "upgrade OWN_D from tracker %d but tracker %d holds line 0x%llx", event.tag,
                 d.owner_tag, static_cast<unsigned long long>(event.line));
    }
  }
  d.request_waiting = true;
  d.last_request_present = first;
  txn.kind = event.op == kReqOwn ? Kind::BridgeOwn : Kind::BridgeOwnData;
  d.queue.push_back(std::move(txn));
  activate(event.line);
}

void Home::accept_write(const WdEvent& event, uint64_t cycle) {
  const Line before = memory(event.line);
  observer_.wd(cycle, event, before, poisoned(event.line));
  stats_.writes++;
  if (!stats_.first_post_cycle) stats_.first_post_cycle = cycle;
  stats_.last_post_cycle = cycle;
  uint64_t line = event.line;
  Dir& d = dir(line);
  if (d.owner != Owner::Bridge) {
    log_.error(cycle, "home", "%s from tracker %d for line 0x%llx that the bridge does not hold (%s)",
               wd_name(event.op), event.tag, static_cast<unsigned long long>(line),
               d.owner == Owner::Agent ? "an agent owns it" : "no owner");
  } else if (d.owner_tag != event.tag) {
    log_.error(cycle, "home", "%s tag %d but tracker %d was granted line 0x%llx", wd_name(event.op), event.tag,
               d.owner_tag, static_cast<unsigned long long>(line));
  }
  if (d.request_waiting && d.owner == Owner::Bridge) {
    log_.error(cycle, "home", "%s for line 0x%llx while its upgrade is outstanding", wd_name(event.op),
               static_cast<unsigned long long>(line));
  }

  // memory and poison
  Line data = memory(line);
  uint64_t be = event.op == kWdStash ? kFullMask : event.be;
  for (int i = 0; i < kLineBytes; i++) {
    if (be & (1ull << i)) data[i] = event.data[i];
  }
  memory_[line] = data;
  if (event.poison) {
    poison_[line] = true;
  } else if (be == kFullMask) {
    poison_[line] = false;
  }
  invalidate_sharers(line, d);
  if (event.op == kWdStash) {
    stats_.stashes++;
    if (event.be != kFullMask) {
      log_.error(cycle, "home", "WR_STASH for line 0x%llx with byte enables %016llx", static_cast<unsigned long long>(line),
                 static_cast<unsigned long long>(event.be));
    }
    if (event.poison) log_.error(cycle, "home", "WR_STASH of poisoned line 0x%llx", static_cast<unsigned long long>(line));
    caches_[event.core][line] = data;
    d.sharers |= 1ull << event.core;
  }
  for (auto& hook : post_hooks) hook(cycle, event, wd_held_.first);

  if (d.snoop_open && !d.snoop_spurious) {
    if (d.write_seen) log_.error(cycle, "home", "second write for line 0x%llx during one snoop", static_cast<unsigned long long>(line));
    d.write_seen = true;
    d.owner = Owner::None;
    d.owner_tag = -1;
    if (d.wb_pend_wait) snoop_done(line, d);
  } else if (d.owner == Owner::Bridge) {
    d.owner = Owner::None;
    d.owner_tag = -1;
  }
  activate(line);
}

void Home::accept_answer(const SrEvent& event, uint64_t cycle, uint64_t first) {
  auto it = snoops_open_.find(event.tag);
  if (it == snoops_open_.end() || !it->second.taken) {
    log_.error(cycle, "home", "snoop answer %s with tag %d that is not open", sr_name(event.op), event.tag);
    return;
  }
  Snoop snoop = it->second;
  snoops_open_.erase(it);
  free_snoop_tags_.push_back(snoop.tag);
  observer_.sr(cycle, event, snoop.line);
  for (auto& hook : answer_hooks) hook(cycle, snoop.line, event.op & 3);
  uint64_t line = snoop.line;
  Dir& d = dir(line);
  int op = event.op & 3;
  stats_.answers[op]++;

  // answers in snoop order, exactly 3 cycles after the snoop or right after the answer before
  if (snoop_order_.empty() || snoop_order_.front() != event.tag) {
    log_.error(cycle, "home", "snoop answer tag %d out of snoop order (expected %d)", event.tag,
               snoop_order_.empty() ? -1 : snoop_order_.front());
  }
  for (auto pos = snoop_order_.begin(); pos != snoop_order_.end(); ++pos) {
    if (*pos == event.tag) {
      snoop_order_.erase(pos);
      break;
    }
  }
  int latency = static_cast<int>(first - snoop.handshake);
  uint64_t expected = std::max(snoop.handshake + 3, last_sr_handshake_ + 1);
  if (first != expected) {
    log_.error(cycle, "home", "snoop %d answer %s presented at cycle %llu, %d cycles after its handshake; expected cycle %llu",
               snoop.tag, sr_name(op), static_cast<unsigned long long>(first), latency,
               static_cast<unsigned long long>(expected));
  }
  last_sr_handshake_ = cycle;
  if (sr_ready_low_ < snoop.handshake) {
    stats_.latency_checked++;
    stats_.max_latency[op] = std::max(stats_.max_latency[op], latency);
    int limit = op == kSrMiss ? config_.miss_limit : config_.hit_limit;
    if (latency > limit) {
      log_.error(cycle, "home", "snoop %d answered %s after %d cycles (required at most %d)", snoop.tag,
                 sr_name(op), latency, limit);
    }
  }

  bool held = d.owner == Owner::Bridge && !d.write_seen;
  switch (op) {
    case kSrMiss:
      if (held && !d.snoop_spurious) {
        log_.error(cycle, "home", "MISS for line 0x%llx that the bridge holds since cycle %llu",
                   static_cast<unsigned long long>(line), static_cast<unsigned long long>(d.grant_cycle));
      }
      snoop_done(line, d);
      break;
    case kSrInv:
    case kSrInvData:
      if (!held) {
        log_.error(cycle, "home", "%s for line 0x%llx that the bridge does not hold", sr_name(op),
                   static_cast<unsigned long long>(line));
      }
      if (op == kSrInvData) {
        const Line& current = memory(line);
        if (event.data != current) {
          log_.error(cycle, "home", "INV_DATA for line 0x%llx carries data other than memory: %s vs %s",
                     static_cast<unsigned long long>(line), hex_line(event.data).c_str(), hex_line(current).c_str());
        }
        if (event.poison != poisoned(line)) {
          log_.error(cycle, "home", "INV_DATA for line 0x%llx poison %d, memory %d",
                     static_cast<unsigned long long>(line), event.poison, poisoned(line));
        }
      }
      // a request first shown after the loss and before this answer is an early re-request
      if (d.request_waiting && d.last_request_present >= snoop.handshake + 3 && d.last_request_present <= cycle) {
        log_.error(cycle, "home", "re-request for line 0x%llx shown at cycle %llu before the snoop answer",
                   static_cast<unsigned long long>(line), static_cast<unsigned long long>(d.last_request_present));
      }
      if (req_held_.valid && req_event_.op != kReqRdOnce && req_event_.line == line &&
          req_held_.first >= snoop.handshake + 3) {
        log_.error(cycle, "home", "re-request for line 0x%llx shown at cycle %llu before the snoop answer",
                   static_cast<unsigned long long>(line), static_cast<unsigned long long>(req_held_.first));
      }
      if (d.owner == Owner::Bridge) {
        d.owner = Owner::None;
        d.owner_tag = -1;
      }
      snoop_done(line, d);
      break;
    case kSrWbPend:
      if (d.snoop_spurious) {
        log_.error(cycle, "home", "WB_PEND for line 0x%llx that the bridge does not hold",
                   static_cast<unsigned long long>(line));
        snoop_done(line, d);
      } else if (d.write_seen) {
        snoop_done(line, d);
      } else if (d.owner != Owner::Bridge) {
        log_.error(cycle, "home", "WB_PEND for line 0x%llx that the bridge does not hold",
                   static_cast<unsigned long long>(line));
        snoop_done(line, d);
      } else {
        d.wb_pend_wait = true;
      }
      break;
  }
}

void Home::bridge_reset() {
  grants_ = OutQueue();
  read_data_ = OutQueue();
  rsp_busy_ = rdd_busy_ = snp_busy_ = false;
  snoop_queue_.clear();
  snoop_order_.clear();
  last_sr_handshake_ = 0;
  tracker_waiting_.clear();
  read_waiting_.clear();
  for (const auto& entry : snoops_open_) free_snoop_tags_.push_back(entry.first);
  snoops_open_.clear();
  for (auto& entry : dir_) {
    Dir& d = entry.second;
    if (d.owner == Owner::Bridge) {
      d.owner = Owner::None;
      d.owner_tag = -1;
    }
    d.request_waiting = false;
    d.upgrade_waiting = false;
    std::deque<Txn> kept;
    for (auto& txn : d.queue) {
      if (txn.kind == Kind::AgentRead || txn.kind == Kind::AgentOwn) kept.push_back(std::move(txn));
    }
    d.queue.swap(kept);
    bool bridge_txn = d.busy && (d.current.kind == Kind::BridgeOwn || d.current.kind == Kind::BridgeOwnData ||
                                 d.current.kind == Kind::BridgeRead);
    if (bridge_txn) d.busy = false;
    if (d.snoop_open) {
      bool spurious = d.snoop_spurious;
      d.snoop_open = false;
      d.snoop_spurious = false;
      d.snoop_tag = -1;
      d.write_seen = false;
      d.wb_pend_wait = false;
      if (!spurious && d.busy) d.phase = Phase::Start;
    }
    if (d.busy || !d.queue.empty()) activate(entry.first);
  }
}

bool Home::quiet() const {
  if (rsp_busy_ || rdd_busy_ || snp_busy_ || !grants_.empty() || !read_data_.empty() || !snoop_queue_.empty()) {
    return false;
  }
  if (!snoops_open_.empty() || !tracker_waiting_.empty() || !read_waiting_.empty()) return false;
  for (uint64_t line : active_) {
    auto it = dir_.find(line);
    if (it != dir_.end() && (it->second.busy || !it->second.queue.empty())) return false;
  }
  return true;
}

std::string Home::pending_summary() const {
  char text[256];
  snprintf(text, sizeof(text), "grants queued %zu, data queued %zu, snoops queued %zu, open %zu, trackers waiting %zu, reads waiting %zu",
           grants_.size(), read_data_.size(), snoop_queue_.size(), snoops_open_.size(), tracker_waiting_.size(),
           read_waiting_.size());
  return text;
}

}  // namespace tb
