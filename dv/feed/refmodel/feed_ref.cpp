#include "feed_ref.h"

#include <algorithm>
#include <limits>
#include <stdexcept>

namespace feed_ref {

namespace {

constexpr uint32_t kGlobalEnd = 0x040;
constexpr uint32_t kCounterEnd = kRegCounterBase + 8 * kNumCounters;
constexpr uint32_t kIrqMask = 0x1f;
constexpr uint32_t kCtrlMask = kChEnable | kChLearn | kChRetx;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

unsigned cells_for(size_t payload_bytes) {
  return static_cast<unsigned>((payload_bytes + kCellBytes - 1) / kCellBytes);
}

uint32_t mac_lo(const Mac& mac) {
  return (uint32_t{mac[2]} << 24) | (uint32_t{mac[3]} << 16) | (uint32_t{mac[4]} << 8) | mac[5];
}

uint32_t mac_hi(const Mac& mac) { return (uint32_t{mac[0]} << 8) | mac[1]; }

void set_mac_lo(Mac& mac, uint32_t value) {
  for (unsigned i = 0; i < 4; i++) mac[2 + i] = static_cast<uint8_t>(value >> (24 - 8 * i));
}

void set_mac_hi(Mac& mac, uint32_t value) {
  mac[0] = static_cast<uint8_t>(value >> 8);
  mac[1] = static_cast<uint8_t>(value);
}

uint32_t session_word(const Session& session, unsigned word) {
  uint32_t value = 0;
  for (unsigned i = 0; i < 4; i++) {
    unsigned at = 4 * word + i;
    value = (value << 8) | (at < session.size() ? session[at] : 0);
  }
  return value;
}

void set_session_word(Session& session, unsigned word, uint32_t value) {
  for (unsigned i = 0; i < 4; i++) {
    unsigned at = 4 * word + i;
    if (at < session.size()) session[at] = static_cast<uint8_t>(value >> (24 - 8 * i));
  }
}

}  // namespace

const char* mode_name(Mode mode) {
  static const char* const names[] = {"OFF", "ARMED", "RUN", "WAIT", "RECOVER", "ENDED"};
  unsigned index = static_cast<unsigned>(mode);
  return index < 6 ? names[index] : "?";
}

Model::Model() : Model(Options{}) {}

Model::Model(const Options& options) : options_(options) {}

void Model::reset(uint64_t cycle) {
  now_ = cycle;
  global_ = GlobalSettings{};
  irq_status_ = 0;
  irq_enable_ = 0;
  held_word_ = 0;
  for (Channel& ch : channels_) ch = Channel{};
  counters_.fill(0);
  bank_cells_.fill(0);
  hold_used_.fill(0);
  pending_.clear();
}

void Model::resync(unsigned line) { count(line, LineCounter::resync); }

bool Model::counter_modelled(unsigned k) {
  return k != counter_index(GlobalCounter::rec_stall) && k != counter_index(GlobalCounter::seq_stall);
}

// registers

ApbResult Model::write(uint32_t addr, uint32_t data, uint64_t cycle) {
  if (cycle > 0) run_until(cycle - 1);
  now_ = std::max(now_, cycle);
  return access(addr, data, true);
}

ApbResult Model::read(uint32_t addr, uint64_t cycle) {
  if (cycle > 0) run_until(cycle - 1);
  now_ = std::max(now_, cycle);
  return access(addr, 0, false);
}

void Model::set_global(const GlobalSettings& settings, uint64_t cycle) {
  write(kRegOwnMacLo, mac_lo(settings.own_mac), cycle);
  write(kRegOwnMacHi, mac_hi(settings.own_mac), cycle);
  write(kRegOwnIp, settings.own_ip, cycle);
  write(kRegOwnPort, settings.own_port, cycle);
  write(kRegGwMacLo, mac_lo(settings.gw_mac), cycle);
  write(kRegGwMacHi, mac_hi(settings.gw_mac), cycle);
  write(kRegSkewWindow, settings.skew_window, cycle);
  write(kRegRetxTimeout, settings.retx_timeout, cycle);
  write(kRegRetxLimits, (uint32_t{settings.retx_max_count} << 16) | (settings.retx_retries & 0xfu), cycle);
}

void Model::set_channel(unsigned channel, const ChannelSettings& settings, uint64_t cycle) {
  write(channel_reg(channel, kChGroupIp), settings.group_ip, cycle);
  write(channel_reg(channel, kChGroupPort), settings.group_port, cycle);
  write(channel_reg(channel, kChServerIp), settings.server_ip, cycle);
  write(channel_reg(channel, kChServerPort), settings.server_port, cycle);
  write(channel_reg(channel, kChHoldLimit), settings.hold_limit, cycle);
  write(channel_reg(channel, kChSession0), session_word(settings.session, 0), cycle);
  write(channel_reg(channel, kChSession1), session_word(settings.session, 1), cycle);
  write(channel_reg(channel, kChSession2), session_word(settings.session, 2), cycle);
  write(channel_reg(channel, kChStartLo), static_cast<uint32_t>(settings.start), cycle);
  write(channel_reg(channel, kChStartHi), static_cast<uint32_t>(settings.start >> 32), cycle);
  set_ctrl(channel, settings.enable, settings.learn, settings.retx, cycle);
}

void Model::set_ctrl(unsigned channel, bool enable, bool learn, bool retx, uint64_t cycle) {
  uint32_t value = (enable ? kChEnable : 0) | (learn ? kChLearn : 0) | (retx ? kChRetx : 0);
  write(channel_reg(channel, kChCtrl), value, cycle);
}

uint32_t Model::channel_status(const Channel& ch) const {
  return static_cast<uint32_t>(ch.mode) | (ch.learned ? 1u << 5 : 0) | ((ch.held_cells & 0x7ffu) << 16);
}

ApbResult Model::access(uint32_t addr, uint32_t data, bool write) {
  ApbResult result;
  addr &= 0xffc;

  // channel table
  if (addr >= kRegChannelBase) {
    unsigned c = (addr - kRegChannelBase) / kChannelStride;
    uint32_t offset = (addr - kRegChannelBase) % kChannelStride;
    Channel& ch = channels_[c];
    ChannelSettings& s = ch.settings;
    switch (offset) {
      case kChCtrl:
        if (write) {
          s.enable = data & kChEnable;
          s.learn = data & kChLearn;
          s.retx = data & kChRetx;
          if (!s.enable) {
            turn_off(c);
          } else if (ch.mode == Mode::off) {
            arm(c);
          }
        }
        result.data = (s.enable ? kChEnable : 0) | (s.learn ? kChLearn : 0) | (s.retx ? kChRetx : 0);
        break;
      case kChGroupIp:
        if (write) s.group_ip = data;
        result.data = s.group_ip;
        break;
      case kChGroupPort:
        if (write) s.group_port = static_cast<uint16_t>(data);
        result.data = s.group_port;
        break;
      case kChServerIp:
        if (write) s.server_ip = data;
        result.data = s.server_ip;
        break;
      case kChServerPort:
        if (write) s.server_port = static_cast<uint16_t>(data);
        result.data = s.server_port;
        break;
      case kChHoldLimit:
        if (write) s.hold_limit = static_cast<uint16_t>(data & 0x7ff);
        result.data = s.hold_limit;
        break;
      case kChSession0:
      case kChSession1:
        if (write) set_session_word(s.session, (offset - kChSession0) / 4, data);
        result.data = session_word(s.session, (offset - kChSession0) / 4);
        break;
      case kChSession2:
        if (write) set_session_word(s.session, 2, data & 0xffff0000u);
        result.data = session_word(s.session, 2);
        break;
      case kChStartLo:
        if (write) s.start = (s.start & 0xffffffff00000000ULL) | data;
        result.data = static_cast<uint32_t>(s.start);
        break;
      case kChStartHi:
        if (write) s.start = (s.start & 0xffffffffULL) | (uint64_t{data} << 32);
        result.data = static_cast<uint32_t>(s.start >> 32);
        break;
      case kChStatus:
        result.data = channel_status(ch);
        result.slverr = write;
        break;
      case kChELo:
        result.data = static_cast<uint32_t>(ch.e);
        result.slverr = write;
        break;
      case kChEHi:
        result.data = static_cast<uint32_t>(ch.e >> 32);
        result.slverr = write;
        break;
      default:
        result.slverr = true;
    }
    if (result.slverr) result.data = 0;
    return result;
  }

  // counters
  if (addr >= kRegCounterBase && addr < kCounterEnd) {
    unsigned k = (addr - kRegCounterBase) / 8;
    if (write) {
      result.slverr = true;
    } else if (addr % 8 == 0) {
      result.data = static_cast<uint32_t>(counters_[k]);
      held_word_ = static_cast<uint32_t>(counters_[k] >> 32);
    } else {
      result.data = held_word_;
    }
    return result;
  }

  if (addr >= kGlobalEnd) {
    result.slverr = true;
    return result;
  }

  // global registers
  bool read_only = false;
  switch (addr) {
    case kRegId:
      result.data = kFeedId;
      read_only = true;
      break;
    case kRegParam:
      result.data = kNumChannels | (kBankCells << 8);
      read_only = true;
      break;
    case kRegCtrl:
      if (write && (data & kCtrlCntClr)) {
        counters_.fill(0);
        held_word_ = 0;
      }
      break;
    case kRegIrqStatus:
      if (write) irq_status_ &= ~data;
      result.data = irq_status_;
      break;
    case kRegIrqEnable:
      if (write) irq_enable_ = data & kIrqMask;
      result.data = irq_enable_;
      break;
    case kRegOwnMacLo:
      if (write) set_mac_lo(global_.own_mac, data);
      result.data = mac_lo(global_.own_mac);
      break;
    case kRegOwnMacHi:
      if (write) set_mac_hi(global_.own_mac, data);
      result.data = mac_hi(global_.own_mac);
      break;
    case kRegOwnIp:
      if (write) global_.own_ip = data;
      result.data = global_.own_ip;
      break;
    case kRegOwnPort:
      if (write) global_.own_port = static_cast<uint16_t>(data);
      result.data = global_.own_port;
      break;
    case kRegGwMacLo:
      if (write) set_mac_lo(global_.gw_mac, data);
      result.data = mac_lo(global_.gw_mac);
      break;
    case kRegGwMacHi:
      if (write) set_mac_hi(global_.gw_mac, data);
      result.data = mac_hi(global_.gw_mac);
      break;
    case kRegSkewWindow:
      if (write) global_.skew_window = static_cast<uint16_t>(data);
      result.data = global_.skew_window;
      break;
    case kRegRetxTimeout:
      if (write) global_.retx_timeout = data & 0xfffff;
      result.data = global_.retx_timeout;
      break;
    case kRegRetxLimits:
      if (write) {
        global_.retx_retries = static_cast<uint8_t>(data & 0xf);
        global_.retx_max_count = static_cast<uint16_t>(data >> 16);
      }
      result.data = (uint32_t{global_.retx_max_count} << 16) | global_.retx_retries;
      break;
    case kRegFreeCells:
      result.data = (kBankCells - bank_cells_[0]) | ((kBankCells - bank_cells_[1]) << 16);
      read_only = true;
      break;
    case kRegHoldFree:
      result.data = (kHoldDescriptors - hold_used_[0]) | ((kHoldDescriptors - hold_used_[1]) << 16);
      read_only = true;
      break;
    default:
      result.slverr = true;
  }
  if (write && read_only) result.slverr = true;
  if (result.slverr) result.data = 0;
  return result;
}

// channel control

bool Model::takes_frames(const Channel& ch) const {
  return ch.mode == Mode::armed || ch.mode == Mode::run || ch.mode == Mode::wait || ch.mode == Mode::recover;
}

void Model::arm(unsigned channel) {
  Channel& ch = channels_[channel];
  ch.mode = ch.settings.learn ? Mode::armed : Mode::run;
  ch.e = ch.settings.start;
  ch.l = {ch.e, ch.e};
  ch.session = ch.settings.session;
  ch.learned = false;
  ch.end.reset();
  ch.retries = 0;
  ch.deadline.reset();
}

void Model::turn_off(unsigned channel) {
  Channel& ch = channels_[channel];
  if (ch.mode == Mode::off) return;
  bool freed = ch.held[0].size() + ch.held[1].size() > 0;
  free_held(channel, LineCounter::drain);
  ch.epoch++;
  if (freed) irq_status_ |= kIrqDrained;
  ch.mode = Mode::off;
  ch.retries = 0;
  ch.deadline.reset();
}

void Model::free_held(unsigned channel, LineCounter counter) {
  Channel& ch = channels_[channel];
  for (unsigned line = 0; line < kNumLines; line++) {
    for (const Held& held : ch.held[line]) {
      outcome(held.frame, line, counter);
      bank_cells_[line] -= held.cells;
      hold_used_[line]--;
      ch.held_cells -= held.cells;
    }
    ch.held[line].clear();
  }
}

void Model::outcome(int64_t frame, unsigned line, LineCounter counter) {
  count(line, counter);
  if (frame >= 0) {
    results_[static_cast<size_t>(frame)].outcome = counter;
    results_[static_cast<size_t>(frame)].cycle = now_;
  }
  switch (counter) {
    case LineCounter::err_tuser:
    case LineCounter::err_length:
    case LineCounter::err_ipv4:
    case LineCounter::err_proto:
    case LineCounter::err_frag:
    case LineCounter::err_channel:
    case LineCounter::err_session:
      irq_status_ |= kIrqError;
      break;
    case LineCounter::ovf_cells:
    case LineCounter::ovf_hold:
      irq_status_ |= kIrqOverflow;
      break;
    default:
      break;
  }
}

// time

int64_t Model::frame(unsigned line, const Frame& frame, uint64_t last_beat) {
  int64_t id = static_cast<int64_t>(results_.size());
  FrameResult result;
  result.line = line;
  results_.push_back(result);
  Arrival arrival;
  arrival.line = line;
  arrival.frame = frame;
  arrival.id = id;
  arrival.decide_at = std::max(last_beat + options_.latency, now_);
  pending_.emplace(std::make_pair(std::max(last_beat, now_), line), std::move(arrival));
  return id;
}

int64_t Model::frame(unsigned line, const FrameSpec& spec, uint64_t last_beat) {
  return frame(line, build_frame(spec), last_beat);
}

std::optional<uint64_t> Model::next_event() const {
  uint64_t next = kNever;
  if (!pending_.empty()) next = pending_.begin()->first.first;
  for (const Channel& ch : channels_)
    if (ch.deadline) next = std::min(next, *ch.deadline);
  if (next == kNever) return std::nullopt;
  return next;
}

void Model::run_until(uint64_t cycle) { step(cycle); }

void Model::step(uint64_t until) {
  for (;;) {
    uint64_t arrival = pending_.empty() ? kNever : pending_.begin()->first.first;
    uint64_t timer = kNever;
    unsigned timer_channel = 0;
    for (unsigned c = 0; c < kNumChannels; c++) {
      if (channels_[c].deadline && *channels_[c].deadline < timer) {
        timer = *channels_[c].deadline;
        timer_channel = c;
      }
    }

    // arrivals of a cycle ahead of its expiries
    if (arrival != kNever && arrival <= until && arrival <= timer) {
      Arrival next = std::move(pending_.begin()->second);
      pending_.erase(pending_.begin());
      now_ = std::max(now_, arrival);
      if (next.matched) {
        arrive(next);
      } else {
        match(next);
      }
    } else if (timer != kNever && timer <= until) {
      now_ = std::max(now_, timer);
      expire(timer_channel);
    } else {
      break;
    }
  }
  now_ = std::max(now_, until);
}

// arrivals

void Model::match(Arrival& arrival) {
  const unsigned line = arrival.line;
  const int64_t id = arrival.id;
  FrameResult& result = results_[static_cast<size_t>(id)];
  result.cycle = now_;
  count(line, LineCounter::frames);

  // parser checks
  Parsed parsed = parse_frame(arrival.frame);
  if (parsed.outcome != LineCounter::record) {
    outcome(id, line, parsed.outcome);
    return;
  }

  // channel match, lowest channel first
  int matched = -1;
  bool retx = false;
  for (unsigned c = 0; c < kNumChannels && matched < 0; c++) {
    const Channel& ch = channels_[c];
    if (!takes_frames(ch)) continue;
    if (parsed.dst_ip == ch.settings.group_ip && parsed.dst_port == ch.settings.group_port) {
      matched = static_cast<int>(c);
    } else if (parsed.dst_ip == global_.own_ip && parsed.dst_port == global_.own_port &&
               parsed.src_ip == ch.settings.server_ip && parsed.src_port == ch.settings.server_port) {
      matched = static_cast<int>(c);
      retx = true;
    }
  }
  if (matched < 0) {
    outcome(id, line, LineCounter::err_channel);
    return;
  }
  result.channel = matched;
  result.retx = retx;
  if (retx) count(line, LineCounter::retx);

  arrival.matched = true;
  arrival.parsed = std::move(parsed);
  arrival.channel = static_cast<unsigned>(matched);
  arrival.retx = retx;
  arrival.epoch = channels_[arrival.channel].epoch;
  arrival.frame.bytes.clear();
  pending_.emplace(std::make_pair(arrival.decide_at, line), std::move(arrival));
}

void Model::arrive(Arrival& arrival) {
  const unsigned line = arrival.line;
  const int64_t id = arrival.id;
  const unsigned c = arrival.channel;
  const bool retx = arrival.retx;
  Parsed& parsed = arrival.parsed;
  Channel& ch = channels_[c];
  results_[static_cast<size_t>(id)].cycle = now_;
  const bool data = parsed.count != kCountHeartbeat && parsed.count != kCountEnd;

  // turned off, or ended, since the match
  if (ch.epoch != arrival.epoch || ch.mode == Mode::off) {
    outcome(id, line, LineCounter::drain);
    return;
  }
  if (ch.mode == Mode::ended) {
    outcome(id, line, data ? LineCounter::duplicate : LineCounter::control);
    return;
  }

  // session
  if (ch.mode != Mode::armed && parsed.session != ch.session) {
    outcome(id, line, LineCounter::err_session);
    return;
  }

  const uint64_t s = parsed.seq;
  const uint64_t n = data ? s + parsed.count : s;
  const unsigned cells = cells_for(parsed.payload.size());

  // early duplicate check and admission
  if (ch.mode != Mode::armed && data && n <= ch.e) {
    outcome(id, line, LineCounter::duplicate);
    return;
  }
  if (options_.model_cells && bank_cells_[line] + cells > kBankCells) {
    outcome(id, line, LineCounter::ovf_cells);
    return;
  }

  // session learning; a retransmission never arms a channel
  if (ch.mode == Mode::armed) {
    if (retx) {
      outcome(id, line, LineCounter::duplicate);
      return;
    }
    ch.session = parsed.session;
    ch.learned = true;
    ch.e = s;
    ch.l = {s, s};
    ch.mode = Mode::run;
  }

  bool advanced = false;
  if (!data) {
    outcome(id, line, LineCounter::control);
    if (!retx) {
      ch.l[line] = std::max(ch.l[line], s);
      if (parsed.count == kCountEnd && !ch.end) ch.end = s;
      check_end(c);
    }
  } else {
    if (!retx) ch.l[line] = std::max(ch.l[line], n);
    if (n <= ch.e) {
      outcome(id, line, LineCounter::duplicate);
    } else if (s <= ch.e) {
      forward(c, line, retx, s, parsed.count, parsed.payload, id);
      advanced = true;
    } else if (retx) {
      outcome(id, line, LineCounter::duplicate);
    } else if (hold_used_[line] >= kHoldDescriptors) {
      outcome(id, line, LineCounter::ovf_hold);
    } else {
      Held held;
      held.s = s;
      held.n = n;
      held.count = parsed.count;
      held.cells = cells;
      held.frame = id;
      held.payload = std::move(parsed.payload);
      ch.held[line].push_back(std::move(held));
      ch.held_cells += cells;
      bank_cells_[line] += cells;
      hold_used_[line]++;
    }
  }
  settle(c, advanced);
}

void Model::forward(unsigned channel, unsigned line, bool retx, uint64_t s, uint16_t count, const Bytes& payload,
                    int64_t frame) {
  Channel& ch = channels_[channel];
  RecordOut out;
  out.cycle = now_;
  out.frame = frame;
  Record& r = out.record;
  r.type = kRecordData;
  r.channel = static_cast<uint8_t>(channel);
  r.source = static_cast<uint8_t>(line + (retx ? kSourceRetxA : kSourceLineA));
  r.count = count;
  r.skip = static_cast<uint16_t>(ch.e - s);
  r.seq = s;
  r.payload_bytes = static_cast<uint16_t>(payload.size());
  r.session = ch.session;
  if (options_.keep_payload) r.payload = payload;
  records_[channel].push_back(std::move(out));

  ch.e = s + count;
  this->count(GlobalCounter::rec_data);
  outcome(frame, line, LineCounter::record);
  check_end(channel);
}

void Model::check_end(unsigned channel) {
  Channel& ch = channels_[channel];
  if (!ch.end || ch.e < *ch.end || !takes_frames(ch)) return;
  RecordOut out;
  out.cycle = now_;
  out.record.type = kRecordEnd;
  out.record.channel = static_cast<uint8_t>(channel);
  out.record.seq = *ch.end;
  out.record.session = ch.session;
  records_[channel].push_back(std::move(out));
  count(GlobalCounter::rec_end);
  irq_status_ |= kIrqEnd;
  ch.mode = Mode::ended;
  ch.deadline.reset();
}

// sequencing

bool Model::reexamine(unsigned channel) {
  Channel& ch = channels_[channel];
  bool moved = false;
  auto ready = [&](unsigned line) { return !ch.held[line].empty() && ch.held[line].front().s <= ch.e; };

  // line A's head whenever it starts at or below E
  while (ch.mode != Mode::ended) {
    unsigned line = 0;
    if (!ready(0)) {
      if (!ready(1)) break;
      line = 1;
    }
    Held taken = std::move(ch.held[line].front());
    ch.held[line].pop_front();
    bank_cells_[line] -= taken.cells;
    hold_used_[line]--;
    ch.held_cells -= taken.cells;
    if (taken.n <= ch.e) {
      outcome(taken.frame, line, LineCounter::duplicate);
    } else {
      forward(channel, line, false, taken.s, taken.count, taken.payload, taken.frame);
      moved = true;
    }
  }
  return moved;
}

uint64_t Model::gap_end(const Channel& ch) const {
  uint64_t g = kNever;
  for (unsigned line = 0; line < kNumLines; line++) {
    if (ch.l[line] <= ch.e) continue;
    g = std::min(g, ch.held[line].empty() ? ch.l[line] : ch.held[line].front().s);
  }
  if (g == kNever || g <= ch.e) throw std::logic_error("gap decision without G above E");
  return g;
}

void Model::settle(unsigned channel, bool advanced) {
  Channel& ch = channels_[channel];
  for (;;) {
    if (ch.mode == Mode::ended) {
      free_held(channel, LineCounter::duplicate);
      ch.deadline.reset();
      return;
    }
    if (ch.mode != Mode::run && ch.mode != Mode::wait && ch.mode != Mode::recover) return;
    if (reexamine(channel)) advanced = true;
    if (ch.mode == Mode::ended) continue;

    const bool past_a = ch.l[0] > ch.e;
    const bool past_b = ch.l[1] > ch.e;
    if (!past_a && !past_b) {
      ch.mode = Mode::run;
      ch.retries = 0;
      ch.deadline.reset();
      return;
    }
    if (ch.held_cells > ch.settings.hold_limit) {
      report_gap(channel);
      advanced = true;
      continue;
    }

    // an advance restarts the window or the retry count
    if (advanced && ch.mode == Mode::recover) {
      ch.retries = 0;
      ch.deadline = now_ + global_.retx_timeout;
    } else if (advanced && ch.mode == Mode::wait) {
      ch.deadline = now_ + global_.skew_window;
    }
    advanced = false;

    if (ch.mode == Mode::recover) return;
    if (past_a && past_b) {
      definite_gap(channel);
      if (ch.mode == Mode::recover) return;
      advanced = true;
      continue;
    }
    if (ch.mode == Mode::run) {
      ch.mode = Mode::wait;
      ch.deadline = now_ + global_.skew_window;
    }
    return;
  }
}

void Model::definite_gap(unsigned channel) {
  Channel& ch = channels_[channel];
  if (ch.settings.retx) {
    send_request(channel);
    ch.mode = Mode::recover;
    ch.retries = 0;
    ch.deadline = now_ + global_.retx_timeout;
  } else {
    report_gap(channel);
  }
}

void Model::report_gap(unsigned channel) {
  Channel& ch = channels_[channel];
  uint64_t g = gap_end(ch);
  RecordOut out;
  out.cycle = now_;
  Record& r = out.record;
  r.type = kRecordGap;
  r.channel = static_cast<uint8_t>(channel);
  r.seq = ch.e;
  r.first_lost = ch.e;
  r.lost_count = g - ch.e;
  r.session = ch.session;
  records_[channel].push_back(std::move(out));
  count(GlobalCounter::rec_gap);
  count(GlobalCounter::msg_lost, g - ch.e);
  irq_status_ |= kIrqGap;

  ch.e = g;
  ch.mode = Mode::run;
  ch.retries = 0;
  ch.deadline.reset();
  check_end(channel);
}

void Model::send_request(unsigned channel) {
  Channel& ch = channels_[channel];
  uint64_t g = gap_end(ch);
  uint64_t most = std::max<uint64_t>(global_.retx_max_count, 1);
  RequestOut out;
  out.channel = channel;
  out.cycle = now_;
  Request& r = out.request;
  r.dst_mac = global_.gw_mac;
  r.src_mac = global_.own_mac;
  r.src_ip = global_.own_ip;
  r.dst_ip = ch.settings.server_ip;
  r.src_port = global_.own_port;
  r.dst_port = ch.settings.server_port;
  r.session = ch.session;
  r.first = ch.e;
  r.count = static_cast<uint16_t>(std::min(g - ch.e, most));
  requests_.push_back(out);
  count(GlobalCounter::requests);
}

void Model::expire(unsigned channel) {
  Channel& ch = channels_[channel];
  ch.deadline.reset();
  if (ch.mode == Mode::wait) {
    definite_gap(channel);
  } else if (ch.mode == Mode::recover) {
    count(GlobalCounter::retx_timeout);
    if (ch.settings.retx && ch.retries < global_.retx_retries) {
      ch.retries++;
      send_request(channel);
      ch.deadline = now_ + global_.retx_timeout;
    } else {
      report_gap(channel);
    }
  }
  settle(channel, false);
}

// results

std::vector<RecordOut> Model::take_records(unsigned channel) {
  std::vector<RecordOut> out;
  out.swap(records_[channel]);
  return out;
}

std::vector<RequestOut> Model::take_requests() {
  std::vector<RequestOut> out;
  out.swap(requests_);
  return out;
}

ChannelView Model::channel(unsigned channel) const {
  const Channel& ch = channels_[channel];
  ChannelView view;
  view.mode = ch.mode;
  view.e = ch.e;
  view.l = ch.l;
  for (unsigned line = 0; line < kNumLines; line++) view.held[line] = static_cast<unsigned>(ch.held[line].size());
  view.held_cells = ch.held_cells;
  view.learned = ch.learned;
  view.session = ch.session;
  view.end = ch.end;
  view.retries = ch.retries;
  view.deadline = ch.deadline;
  return view;
}

// stream checker

void StreamChecker::start(unsigned channel, uint64_t e) {
  State& st = state_[channel];
  st.next = e;
  st.ended = false;
}

void StreamChecker::sent(unsigned channel, uint64_t seq, const Bytes& message) {
  state_[channel].sent[seq] = hash(message);
}

void StreamChecker::sent_packet(unsigned channel, uint64_t seq, const std::vector<Bytes>& messages) {
  for (size_t i = 0; i < messages.size(); i++) sent(channel, seq + i, messages[i]);
}

uint64_t StreamChecker::hash(const Bytes& message) {
  uint64_t value = 0xcbf29ce484222325ULL ^ message.size();
  for (uint8_t byte : message) {
    value ^= byte;
    value *= 0x100000001b3ULL;
  }
  return value;
}

bool StreamChecker::fail(unsigned channel, const std::string& what) {
  error_count_++;
  if (errors_.size() < 100) errors_.push_back("channel " + std::to_string(channel) + ": " + what);
  return false;
}

bool StreamChecker::record(const Record& r) {
  const unsigned c = r.channel;
  if (c >= kNumChannels) return fail(c, "channel out of range");
  State& st = state_[c];
  if (st.ended) return fail(c, "record after the end record: " + describe(r));

  if (r.type == kRecordData) {
    if (r.count == kCountHeartbeat || r.count == kCountEnd) return fail(c, "data record of count " + std::to_string(r.count));
    if (r.skip >= r.count) return fail(c, "skip not below count: " + describe(r));
    if (!st.next) st.next = r.seq + r.skip;
    if (r.seq + r.skip != *st.next)
      return fail(c, "new messages start at " + std::to_string(r.seq + r.skip) + ", expected " +
                         std::to_string(*st.next) + ": " + describe(r));
    if (r.payload.size() != r.payload_bytes) return fail(c, "payload of " + std::to_string(r.payload.size()) +
                                                               " bytes: " + describe(r));
    std::vector<Bytes> messages;
    if (!split_blocks(r.payload, r.count, messages)) return fail(c, "message blocks do not fill the payload: " + describe(r));
    for (size_t i = 0; i < messages.size(); i++) {
      uint64_t seq = r.seq + i;
      if (contents_ && !contents_(c, seq, messages[i])) return fail(c, "message " + std::to_string(seq) + " differs");
      auto it = st.sent.find(seq);
      if (it != st.sent.end() && it->second != hash(messages[i]))
        return fail(c, "message " + std::to_string(seq) + " differs from the one sent");
    }
    st.next = r.seq + r.count;
    st.delivered += r.count - r.skip;
  } else if (r.type == kRecordGap) {
    if (r.lost_count == 0) return fail(c, "empty gap record");
    if (r.first_lost != r.seq) return fail(c, "gap first lost differs from its sequence number");
    if (!st.next) st.next = r.first_lost;
    if (r.first_lost != *st.next)
      return fail(c, "gap starts at " + std::to_string(r.first_lost) + ", expected " + std::to_string(*st.next));
    st.next = r.first_lost + r.lost_count;
    st.lost += r.lost_count;
  } else if (r.type == kRecordEnd) {
    if (st.next && r.seq != *st.next)
      return fail(c, "end record at " + std::to_string(r.seq) + ", sequence reached " + std::to_string(*st.next));
    st.ended = true;
  } else {
    return fail(c, "record type " + std::to_string(r.type));
  }

  // messages far behind can no longer be skipped over
  if (st.sent.size() > st.prune_at) {
    uint64_t keep_from = *st.next > (1u << 17) ? *st.next - (1u << 17) : 0;
    for (auto it = st.sent.begin(); it != st.sent.end();) it = it->first < keep_from ? st.sent.erase(it) : std::next(it);
    st.prune_at = std::max<size_t>(1u << 16, 2 * st.sent.size());
  }
  return true;
}

bool StreamChecker::expect_ended(unsigned channel) {
  if (!state_[channel].ended) return fail(channel, "no end record");
  return true;
}

}  // namespace feed_ref
