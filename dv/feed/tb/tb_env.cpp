#include "tb_env.h"

namespace feedtb {

Env::Env(const RunOptions& options)
    : rng(options.seed * 7919 + 1),
      settings(default_settings(options.seed)),
      apb(log),
      lines{LineDriver(0, log, options.seed * 7919 + 2), LineDriver(1, log, options.seed * 7919 + 3)},
      records("records", log, options.seed * 7919 + 4),
      requests("requests", log, options.seed * 7919 + 5),
      checker(log, streams),
      server(log, settings, streams, checker, options.seed * 7919 + 6),
      model(fr::Model::Options{4, false, false}),
      options_(options) {
  apb.observer = [this](uint64_t cycle, const ApbOp& op, uint32_t, bool) {
    if (op.write) model.write(op.addr, op.data, cycle);
    if (op.write && log.verbose())
      log.info("%llu apb write 0x%03x 0x%08x", static_cast<unsigned long long>(cycle), op.addr, op.data);
  };
  for (int l = 0; l < kNumLines; l++) {
    lines[l].on_start = [this](const TxFrame& frame, uint64_t cycle) { frame_started(frame, cycle); };
    lines[l].on_end = [this](const TxFrame& frame, uint64_t cycle, bool counted) { frame_ended(frame, cycle, counted); };
    lines[l].on_resync = [this, l](uint64_t) {
      ledger.line[l][kResync]++;
      model.resync(static_cast<unsigned>(l));
    };
  }
  records.on_packet = [this](const Packet& packet) {
    checker.take(packet);
    if (log.verbose()) {
      fr::Record record;
      fr::parse_record(library_beats(packet), record);
      log.info("%llu record %s", static_cast<unsigned long long>(packet.first_cycle), fr::describe(record).c_str());
    }
  };
  requests.on_packet = [this](const Packet& packet) {
    ledger.requests++;
    server.take(packet);
    if (log.verbose() && !server.seen.empty())
      log.info("%llu request channel %d first %llu count %u", static_cast<unsigned long long>(packet.first_cycle),
               server.seen.back().channel, static_cast<unsigned long long>(server.seen.back().first), server.seen.back().count);
  };
  server.send = [this](int line, const PacketPlan& plan, uint64_t not_before) { send(line, plan, not_before, true); };

  std::vector<std::string> args = {"feed_tb", "+verilator+rand+reset+2",
                                   "+verilator+seed+" + std::to_string(options.seed % 1000000 + 1)};
  for (const auto& arg : options.plusargs) args.push_back(arg);
  design_ = options.reference ? make_reference_design() : make_design(args);
}

Env::~Env() = default;

void Env::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    if (cycle_ >= watchdog_limit) {
      log.error(cycle_, "watchdog", "test still running after %llu cycles",
                static_cast<unsigned long long>(watchdog_limit));
      throw WatchdogExpired();
    }
    bool reset = reset_left_ > 0;
    if (reset && !was_reset_) {
      apb.drop();
      records.drop();
      requests.drop();
      for (auto& line : lines) line.reset_seen();
      ledger = Ledger();
      checker.clear_totals();
      records.clear_stall_cycles();
      cleared_ = false;
      model.reset(cycle_);
      for (int c = 0; c < kNumChannels; c++) {
        checker.history[c].clear();
        checker.history_cycles[c].clear();
        model_records_base_[c] = model.records(static_cast<unsigned>(c)).size();
      }
      model_requests_base_ = model.requests().size();
      requests_base_ = server.seen.size();
      for (int c = 0; c < kNumChannels; c++) {
        settings.channels[c].enable = false;
        checker.disarm(c);
      }
      for (auto& hook : reset_hooks) hook(cycle_);
    }
    was_reset_ = reset;
    for (auto& tick : tickers) tick(cycle_);

    // a cycle whose opening edge saw i_rst_n low holds reset values
    bool reset_cycle = reset && reset_edge_;
    pins_.i_rst_n = !reset;
    for (int l = 0; l < kNumLines; l++) lines[l].drive(pins_.rx[l], cycle_, reset);
    records.drive(pins_.rec, cycle_, reset);
    requests.drive(pins_.tx, cycle_, reset);
    apb.drive(pins_, reset, rng);
    design_->settle(pins_);

    if (reset_cycle && (pins_.o_pready || pins_.o_irq))
      log.error(cycle_, "reset", "o_pready or o_irq high in reset");
    records.sample(pins_.rec, cycle_, reset, reset_cycle);
    requests.sample(pins_.tx, cycle_, reset, reset_cycle);
    apb.sample(pins_, cycle_, reset);

    design_->edge();
    if (design_->take_error()) {
      design_errors_++;
      log.error(cycle_, "rtl", "assertion or $error in the design (message above)");
      if (design_errors_ >= assertion_limit) {
        log.error(cycle_, "harness", "stopped after %llu design errors", static_cast<unsigned long long>(design_errors_));
        throw WatchdogExpired();
      }
    }
    if (log.errors() >= error_limit) {
      log.error(cycle_, "harness", "stopped after %d errors", log.errors());
      throw WatchdogExpired();
    }
    model.run_until(cycle_);
    reset_edge_ = reset;
    if (reset) reset_left_--;
    cycle_++;
  }
}

void Env::reset(int cycles) {
  assert_reset(cycles);
  step(static_cast<uint64_t>(cycles));
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= limit) {
      log.error(cycle_, "watchdog", "%s not reached after %llu cycles", what, static_cast<unsigned long long>(limit));
      return false;
    }
    step();
  }
  return true;
}

uint32_t Env::apb_read(uint32_t addr, bool* slverr) {
  bool done = false;
  uint32_t value = 0;
  bool error = false;
  ApbOp op;
  op.addr = addr;
  op.done = [&](uint64_t, uint32_t data, bool err) {
    done = true;
    value = data;
    error = err;
  };
  apb.push(std::move(op));
  run_until([&] { return done; }, 100, "APB read");
  if (slverr) {
    *slverr = error;
  } else if (error) {
    log.error(cycle_, "apb", "read of 0x%03x completed with o_pslverr", addr);
  }
  return value;
}

bool Env::apb_write(uint32_t addr, uint32_t data) {
  bool done = false;
  bool error = false;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.done = [&](uint64_t, uint32_t, bool err) {
    done = true;
    error = err;
  };
  apb.push(std::move(op));
  run_until([&] { return done; }, 100, "APB write");
  return error;
}

uint64_t Env::read_counter(int k) {
  uint32_t low = apb_read(kRegCntLo + kCntStride * static_cast<uint32_t>(k));
  uint32_t high = apb_read(kRegCntHi + kCntStride * static_cast<uint32_t>(k));
  return static_cast<uint64_t>(high) << 32 | low;
}

Counters Env::read_counters() {
  Counters counters{};
  for (int k = 0; k < kNumCounters; k++) counters[k] = read_counter(k);
  return counters;
}

void Env::program_globals() {
  const Settings& s = settings;
  auto expect_ok = [&](uint32_t addr, uint32_t data) {
    if (apb_write(addr, data)) log.error(cycle_, "apb", "write of 0x%03x completed with o_pslverr", addr);
  };
  expect_ok(kRegOwnMacLo, static_cast<uint32_t>(s.own_mac));
  expect_ok(kRegOwnMacHi, static_cast<uint32_t>(s.own_mac >> 32) & 0xffff);
  expect_ok(kRegOwnIp, s.own_ip);
  expect_ok(kRegOwnPort, s.own_port);
  expect_ok(kRegGwMacLo, static_cast<uint32_t>(s.gw_mac));
  expect_ok(kRegGwMacHi, static_cast<uint32_t>(s.gw_mac >> 32) & 0xffff);
  expect_ok(kRegSkewWindow, s.skew_window);
  expect_ok(kRegRetxTimeout, s.retx_timeout);
  expect_ok(kRegRetxLimits, static_cast<uint32_t>(s.retx_retries & 0xf) | static_cast<uint32_t>(s.retx_max_count) << 16);
  expect_ok(kRegIrqEnable, s.irq_enable);
}

void Env::program_channel(int channel) {
  const ChannelSettings& c = settings.channels[channel];
  auto write = [&](uint32_t offset, uint32_t data) {
    if (apb_write(channel_reg(channel, offset), data))
      log.error(cycle_, "apb", "write of channel %d offset 0x%02x completed with o_pslverr", channel, offset);
  };
  write(kChGroupIp, c.group_ip);
  write(kChGroupPort, c.group_port);
  write(kChServerIp, c.server_ip);
  write(kChServerPort, c.server_port);
  write(kChHoldLimit, c.hold_limit);
  write(kChSession0, session_word(c.session, 0));
  write(kChSession1, session_word(c.session, 1));
  write(kChSession2, session_word(c.session, 2));
  write(kChStartLo, static_cast<uint32_t>(c.start));
  write(kChStartHi, static_cast<uint32_t>(c.start >> 32));
}

void Env::write_ctrl(int channel) {
  if (apb_write(channel_reg(channel, kChCtrl), settings.channels[channel].ctrl()))
    log.error(cycle_, "apb", "CH_CTRL write of channel %d completed with o_pslverr", channel);
}

int Env::channel_mode(int channel) { return static_cast<int>(apb_read(channel_reg(channel, kChStatus)) & 7); }

uint64_t Env::channel_e(int channel) {
  uint32_t low = apb_read(channel_reg(channel, kChELo));
  uint32_t high = apb_read(channel_reg(channel, kChEHi));
  return static_cast<uint64_t>(high) << 32 | low;
}


void Env::start() {
  reset(8);
  step(2);
  for (int l = 0; l < kNumLines; l++) {
    PacketPlan plan;
    plan.noise = 64 + rng.below(100);
    send(l, plan);
  }
  run_until([this] { return lines_idle(); }, 1000, "resynchronisation frames");
  program_globals();
}

void Env::enable(int channel, bool learn, bool retx) {
  ChannelSettings& c = settings.channels[channel];
  c.enable = true;
  c.learn = learn;
  c.retx = retx;
  program_channel(channel);
  write_ctrl(channel);

  // a frame matched before the write shows in CH_STATUS may still find the channel off
  step(kCtrlSettle);
  if (learn) {
    checker.arm_learn(channel, c.session);
  } else {
    checker.arm(channel, c.start, c.session);
  }
}

void Env::disable(int channel) {
  settings.channels[channel].enable = false;
  write_ctrl(channel);
}

fr::Frame Env::build(const PacketPlan& plan) const {
  if (plan.noise) {
    fr::Frame frame;
    Bytes& bytes = frame.bytes;
    bytes.resize(plan.noise);
    uint64_t state = plan.noise * 0x9e3779b97f4a7c15ull + frames.size();
    for (auto& byte : bytes) {
      state = state * 6364136223846793005ull + 1442695040888963407ull;
      byte = static_cast<uint8_t>(state >> 56);
    }
    return frame;
  }
  const ChannelSettings& channel = settings.channels[plan.channel];
  fr::FrameSpec spec;
  if (plan.retx) {
    spec.to = fr::retx_endpoints(channel.server_ip, channel.server_port, settings.own_ip, settings.own_port,
                                 fr::mac_bytes(settings.own_mac));
  } else {
    spec.to = fr::feed_endpoints(channel.group_ip, channel.group_port);
  }
  spec.vlan = plan.vlan;
  spec.ihl = plan.ihl;
  spec.session = plan.session ? *plan.session : channel.session;
  spec.seq = plan.seq;
  spec.count = plan.count;
  if (plan.data()) spec.payload = streams.blocks(plan.channel, plan.seq, plan.seq + plan.count);
  spec.padding = plan.padding;
  spec.pad_byte = static_cast<uint8_t>(plan.seq * 37 + 5);
  spec.fault = plan.fault;
  fr::Frame frame = fr::build_frame(spec);
  if (plan.cut) {
    frame.bytes.resize(plan.cut);
    if (frame.bytes.size() < plan.cut_fill) frame.bytes.resize(plan.cut_fill, 0);
  }
  return frame;
}

int Env::send(int line, const PacketPlan& plan, uint64_t not_before_units, bool answer) {
  SentFrame sent;
  sent.plan = plan;
  sent.line = line;
  fr::Frame built = build(plan);
  Bytes& bytes = built.bytes;
  bool tuser = built.tuser;
  fr::Parsed parsed = fr::parse_frame(bytes, tuser);
  sent.header.outcome = static_cast<int>(parsed.outcome);
  sent.header.src_ip = parsed.src_ip;
  sent.header.dst_ip = parsed.dst_ip;
  sent.header.src_port = parsed.src_port;
  sent.header.dst_port = parsed.dst_port;
  sent.header.session = parsed.session;
  sent.header.count = parsed.count;
  sent.bytes = bytes.size();
  int tag = static_cast<int>(frames.size());
  frames.push_back(sent);

  TxFrame frame;
  frame.bytes = std::move(bytes);
  frame.tuser = tuser;
  frame.not_before = not_before_units;
  frame.tag = tag;
  if (answer) {
    lines[line].push_answer(std::move(frame));
  } else {
    lines[line].push_feed(std::move(frame));
  }
  return tag;
}

void Env::frame_started(const TxFrame& frame, uint64_t cycle) {
  SentFrame& sent = frames[static_cast<size_t>(frame.tag)];
  sent.started = true;
  sent.first_cycle = cycle;
}

void Env::frame_ended(const TxFrame& frame, uint64_t cycle, bool counted) {
  SentFrame& sent = frames[static_cast<size_t>(frame.tag)];
  sent.done = true;
  sent.counted = counted;
  sent.last_cycle = cycle;
  if (log.verbose()) {
    const PacketPlan& plan = sent.plan;
    log.info("%llu line %c frame %d %s: first beat %llu, channel %d%s seq %llu count %u, outcome %s",
             static_cast<unsigned long long>(cycle), "AB"[sent.line], frame.tag, counted ? "ends" : "discarded", static_cast<unsigned long long>(sent.first_cycle),
             plan.channel, plan.retx ? " retransmission" : "", static_cast<unsigned long long>(plan.seq), plan.count,
             plan.noise ? "noise" : outcome_name(sent.header.outcome));
  }
  if (counted) {
    fr::Frame copy;
    copy.bytes = frame.bytes;
    copy.tuser = frame.tuser;
    sent.model_frame = model.frame(static_cast<unsigned>(sent.line), copy, cycle);
    account(sent);
    if (sent.header.outcome == kRecord && sent.plan.fault == fr::Fault::none && !sent.plan.noise) {
      checker.sent(sent);
      if (!sent.plan.retx) server.offered(sent.plan.channel, sent.plan.end());
    }
  }
  for (auto& hook : frame_hooks) hook(sent);
}

void Env::account(SentFrame& sent) {
  int l = sent.line;
  const FrameHeader& header = sent.header;
  ledger.line[l][kFrames]++;
  if (header.outcome != kRecord) {
    ledger.line[l][header.outcome]++;
    return;
  }

  int channel = -1;
  bool retx = false;
  for (int c = 0; c < kNumChannels && channel < 0; c++) {
    const ChannelSettings& settings_c = settings.channels[c];
    if (!settings_c.enable) continue;
    if (header.dst_ip == settings_c.group_ip && header.dst_port == settings_c.group_port) {
      channel = c;
    } else if (header.dst_ip == settings.own_ip && header.dst_port == settings.own_port &&
               header.src_ip == settings_c.server_ip && header.src_port == settings_c.server_port) {
      channel = c;
      retx = true;
    }
  }
  if (channel < 0) {
    ledger.line[l][kErrChannel]++;
    return;
  }
  if (retx) ledger.line[l][kRetx]++;
  if (header.session != checker.tracks[channel].session) {
    ledger.line[l][kErrSession]++;
    return;
  }
  if (header.count == kHeartbeat || header.count == kEndOfSession) {
    ledger.line[l][kControl]++;
    return;
  }
  ledger.taken[l]++;
}

void Env::clear_counters() {
  if (apb_write(kRegCtrl, kCtrlCntClr)) log.error(cycle_, "apb", "CNT_CLR write completed with o_pslverr");
  ledger = Ledger();
  checker.clear_totals();
  records.clear_stall_cycles();
  cleared_ = true;
}

bool Env::wait_idle(uint64_t limit) {
  uint64_t begin = cycle_;
  if (!run_until([this] { return lines_idle(); }, limit, "lines idle")) return false;
  const uint32_t all_cells = kCellsPerBank | kCellsPerBank << 16;
  const uint32_t all_holds = kHoldDescriptors | kHoldDescriptors << 16;

  // the limit runs from the last record, because answers that fill a long gap a part at a time
  // restart the timeout and the retry count
  while (cycle_ - std::max(begin, records.last_beat_cycle()) < limit) {
    step(128);
    if (records.mid_packet() || cycle_ - records.last_beat_cycle() < 128) continue;
    if (apb_read(kRegFreeCells) != all_cells || apb_read(kRegHoldFree) != all_holds) continue;

    // a gap with nothing held still waits for its timer
    bool open = false;
    for (int c = 0; c < kNumChannels && !open; c++) {
      if (!checker.tracks[c].armed || !settings.channels[c].enable) continue;
      int mode = channel_mode(c);
      open = mode == kModeWait || mode == kModeRecover;
    }
    if (!open) return true;
    step(256);
  }
  return false;
}

void Env::finish() {
  const uint32_t all_cells = kCellsPerBank | kCellsPerBank << 16;
  const uint32_t all_holds = kHoldDescriptors | kHoldDescriptors << 16;
  bool idle = wait_idle(settings.gap_bound() + 20000);
  step(16);
  uint32_t free_cells = apb_read(kRegFreeCells);
  uint32_t hold_free = apb_read(kRegHoldFree);
  if (!accounting.allow_held) {
    if (!idle || free_cells != all_cells || hold_free != all_holds)
      log.error(cycle_, "finish", "not idle: FREE_CELLS 0x%08x, HOLD_FREE 0x%08x", free_cells, hold_free);
  }

  if (records.mid_packet()) log.error(cycle_, "finish", "a record has beats but no tlast");
  if (requests.mid_packet()) log.error(cycle_, "finish", "a request beat came without tlast");

  Counters counters = read_counters();
  auto check = [&](int k, uint64_t expected, const char* why) {
    if (counters[k] != expected)
      log.error(cycle_, "counters", "%s is %llu, expected %llu (%s)", counter_name(k),
                static_cast<unsigned long long>(counters[k]), static_cast<unsigned long long>(expected), why);
  };
  for (int l = 0; l < kNumLines; l++) {
    uint64_t sum = 0;
    for (int i = kRecord; i <= kDrain; i++) sum += counters[line_counter(l, i)];
    check(line_counter(l, kFrames), sum, "sum of the outcome counters");
    check(line_counter(l, kFrames), ledger.line[l][kFrames], "frames ended in sync");
    check(line_counter(l, kResync), ledger.line[l][kResync], "discards after reset");
    for (int i : {kErrTuser, kErrLength, kErrIpv4, kErrProto, kErrFrag})
      check(line_counter(l, i), ledger.line[l][i], "faulty frames sent");
    check(line_counter(l, kRecord), checker.records_from[l], "data records from the line");
    if (accounting.channels_static) {
      for (int i : {kErrChannel, kErrSession, kRetx})
        check(line_counter(l, i), ledger.line[l][i], "frames of the channel table");

      // a heartbeat or end packet needs an arrival slot, so it can end as OVF_CELLS
      uint64_t control = counters[line_counter(l, kControl)];
      uint64_t ovf_cells = counters[line_counter(l, kOvfCells)];
      uint64_t sent_control = ledger.line[l][kControl];
      if (control > sent_control || control + ovf_cells < sent_control)
        log.error(cycle_, "counters", "%s is %llu, expected %llu less up to %llu of OVF_CELLS (frames of the channel table)",
                  counter_name(line_counter(l, kControl)), static_cast<unsigned long long>(control),
                  static_cast<unsigned long long>(sent_control), static_cast<unsigned long long>(ovf_cells));
      uint64_t rest = control + counters[line_counter(l, kDuplicate)] + ovf_cells +
                      counters[line_counter(l, kOvfHold)] + counters[line_counter(l, kDrain)];
      uint64_t taken = ledger.taken[l] >= checker.records_from[l] ? ledger.taken[l] - checker.records_from[l] : 0;
      if (rest != taken + sent_control)
        log.error(cycle_, "counters", "line %c: CONTROL + DUPLICATE + OVF_CELLS + OVF_HOLD + DRAIN is %llu, expected %llu",
                  "AB"[l], static_cast<unsigned long long>(rest), static_cast<unsigned long long>(taken + sent_control));
    }
  }
  check(global_counter(kRecData), checker.data_records, "data records seen");
  check(global_counter(kRecGap), checker.gap_records, "gap records seen");
  check(global_counter(kRecEnd), checker.end_records, "end records seen");
  check(global_counter(kMsgLost), checker.lost_messages, "lost counts of the gap records");
  check(global_counter(kRequests), ledger.requests, "request frames seen");
  check(global_counter(kRecStall), records.stall_cycles(), "cycles with o_rec_tvalid high and i_rec_tready low");
  for (int k : accounting.zero) check(k, 0, "none expected");
  for (auto& [k, value] : accounting.exact) check(k, value, "expected by the test");
  last_counters = counters;
  compare_model(counters);

  // interrupt status since reset
  if (!cleared_) {
    uint32_t status = apb_read(kRegIrqStatus);
    uint64_t errors = 0;
    uint64_t overflows = 0;
    for (int l = 0; l < kNumLines; l++) {
      for (int i = kErrTuser; i <= kErrSession; i++) errors += counters[line_counter(l, i)];
      overflows += counters[line_counter(l, kOvfCells)] + counters[line_counter(l, kOvfHold)];
    }
    uint32_t expected = (checker.gap_records ? 1u << kIrqGap : 0) | (checker.end_records ? 1u << kIrqEnd : 0) |
                        (overflows ? 1u << kIrqOverflow : 0) | (errors ? 1u << kIrqError : 0);
    if ((status & 0xf) != expected)
      log.error(cycle_, "finish", "IRQ_STATUS 0x%x, expected 0x%x in bits 3 to 0", status, expected);
    step(2);
    bool irq = (status & settings.irq_enable) != 0;
    if (pins_.o_irq != irq)
      log.error(cycle_, "finish", "o_irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", pins_.o_irq, status,
                settings.irq_enable);
  }

  // every armed channel has delivered up to its E and holds nothing
  for (int c = 0; c < kNumChannels; c++) {
    const Track& track = checker.tracks[c];
    if (!track.armed || !settings.channels[c].enable) continue;
    uint32_t status = apb_read(channel_reg(c, kChStatus));
    int mode = static_cast<int>(status & 7);
    uint32_t held = status >> 16 & 0x7ff;
    if (accounting.allow_held) continue;
    if (held) log.error(cycle_, "finish", "channel %d still holds %u cells", c, held);
    if (track.ended ? mode != kModeEnded : (mode != kModeRun && mode != kModeArmed))
      log.error(cycle_, "finish", "channel %d in mode %s%s", c, mode_name(mode), track.ended ? " after its end record" : "");
    if (track.started) {
      uint64_t e = channel_e(c);
      if (e != track.e)
        log.error(cycle_, "finish", "channel %d E is %llu, its records end at %llu", c, static_cast<unsigned long long>(e),
                  static_cast<unsigned long long>(track.e));
    }
  }
}


void Env::check_model() {
  step(8);
  bool records = accounting.model_records;
  accounting.model_records = false;
  compare_model(read_counters());
  accounting.model_records = records;
}

void Env::compare_model(const Counters& counters) {
  model.run_until(cycle_);
  if (log.verbose()) {
    for (const SentFrame& sent : frames) {
      if (sent.model_frame < 0) continue;
      const fr::FrameResult& result = model.result(sent.model_frame);
      log.info("model: frame %lld line %c decided %llu as %s", static_cast<long long>(&sent - frames.data()), "AB"[sent.line],
               static_cast<unsigned long long>(result.cycle),
               result.outcome == fr::LineCounter::count ? "held" : outcome_name(static_cast<int>(result.outcome)));
    }
  }
  if (accounting.model_unless_overflow &&
      counters[line_counter(0, kOvfCells)] + counters[line_counter(1, kOvfCells)] > 0) {
    log.info("frames dropped for want of cells, so the reference model is not compared");
    return;
  }

  // the model decides every frame a fixed time after its last beat, but a sequencer held by a
  // full record queue lets both copies of a packet wait, and which is decided first is free
  bool lines_free = accounting.model_lines_free;
  if (!lines_free && counters[global_counter(kSeqStall)] > 0) {
    lines_free = true;
    log.info("the sequencer was held for %llu cycles, so a record's line is not compared with the reference model",
             static_cast<unsigned long long>(counters[global_counter(kSeqStall)]));
  }
  if (accounting.model_counters) {
    for (int k = 0; k < kNumCounters; k++) {
      if (!fr::Model::counter_modelled(static_cast<unsigned>(k))) continue;
      int index = k % kLineCounters;
      if (lines_free && k < 2 * kLineCounters && (index == kRecord || index == kDuplicate)) {
        if (k >= kLineCounters) continue;
        uint64_t seen = counters[k] + counters[k + kLineCounters];
        uint64_t want = model.counter(static_cast<unsigned>(k)) + model.counter(static_cast<unsigned>(k + kLineCounters));
        if (seen != want)
          log.error(cycle_, "model", "%s of both lines is %llu, the reference model has %llu", counter_name(k),
                    static_cast<unsigned long long>(seen), static_cast<unsigned long long>(want));
        continue;
      }
      if (counters[k] != model.counter(static_cast<unsigned>(k)))
        log.error(cycle_, "model", "%s is %llu, the reference model has %llu", counter_name(k),
                  static_cast<unsigned long long>(counters[k]),
                  static_cast<unsigned long long>(model.counter(static_cast<unsigned>(k))));
    }
  }
  if (!accounting.model_records) return;
  for (int c = 0; c < kNumChannels; c++) {
    const auto& all = model.records(static_cast<unsigned>(c));
    std::vector<fr::RecordOut> expected(all.begin() + static_cast<long>(model_records_base_[c]), all.end());
    const auto& seen = checker.history[c];
    size_t n = std::min(expected.size(), seen.size());
    for (size_t i = 0; i < n; i++) {
      fr::Record want = expected[i].record;
      want.payload.clear();
      fr::Record got = seen[i];
      if (lines_free) {
        want.source &= 2;
        got.source &= 2;
      }
      if (want != got) {
        log.error(cycle_, "model", "channel %d record %zu is %s, the reference model has %s", c, i,
                  fr::describe(seen[i]).c_str(), fr::describe(want).c_str());
        break;
      }
    }
    if (expected.size() != seen.size())
      log.error(cycle_, "model", "channel %d sent %zu records, the reference model %zu", c, seen.size(),
                expected.size());
  }
  // Requests are compared channel by channel, because the order of two channels' requests
  // decided within a few cycles of each other is free.
  const auto& all = model.requests();
  size_t expected = all.size() - model_requests_base_;
  size_t seen_count = server.seen.size() - requests_base_;
  if (expected != seen_count) {
    log.error(cycle_, "model", "%zu requests sent, the reference model has %zu", seen_count, expected);
  }
  std::vector<std::vector<const fr::RequestOut*>> want_by_channel(kNumChannels);
  std::vector<std::vector<const RequestSeen*>> seen_by_channel(kNumChannels);
  for (size_t i = model_requests_base_; i < all.size(); i++) want_by_channel[all[i].channel].push_back(&all[i]);
  for (size_t i = requests_base_; i < server.seen.size(); i++)
    seen_by_channel[server.seen[i].channel].push_back(&server.seen[i]);
  for (int c = 0; c < kNumChannels; c++) {
    const auto& want = want_by_channel[c];
    const auto& seen = seen_by_channel[c];
    if (want.size() != seen.size()) {
      log.error(cycle_, "model", "channel %d sent %zu requests, the reference model %zu", c, seen.size(),
                want.size());
      continue;
    }
    for (size_t i = 0; i < want.size(); i++) {
      if (want[i]->request.first != seen[i]->first || want[i]->request.count != seen[i]->count) {
        log.error(cycle_, "model", "request %zu of channel %d is first %llu count %u, the reference model has %s",
                  i, c, static_cast<unsigned long long>(seen[i]->first), seen[i]->count,
                  fr::describe(want[i]->request).c_str());
        break;
      }
    }
  }
}

}  // namespace feedtb
