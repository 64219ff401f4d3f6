#include "tb_env.h"


namespace tb {

Env::Env(const RunOptions& options)
    : ref(log),
      home(log, ref, options.seed * 7919 + 1),
      axi(log, ref, options.seed * 7919 + 2),
      apb(log, ref),
      agents(home, options.seed * 7919 + 3),
      rng(options.seed * 7919 + 4),
      options_(options) {
  std::vector<std::string> args = {"bnt_tb", "+verilator+rand+reset+2",
                                   "+verilator+seed+" + std::to_string(options.seed % 1000000 + 1)};
  for (const auto& arg : options.plusargs) args.push_back(arg);
  design_ = make_design(args);
  ref.initial_memory([this](uint64_t line) {
    bnt_ref::HomeLine out;
    Line data;
    bool poison = false;
    home.initial(line, data, poison);
    for (int i = 0; i < kLineBytes; i++) out.data[i] = data[i];
    out.poison = poison;
    return out;
  });
}

Env::~Env() = default;

void Env::assert_reset(int cycles) { reset_left_ = cycles; }

void Env::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    if (cycle_ >= watchdog_limit) {
      log.error(cycle_, "watchdog", "test still running after %llu cycles; %s; %s",
                static_cast<unsigned long long>(watchdog_limit), axi.pending_summary().c_str(),
                home.pending_summary().c_str());
      throw WatchdogExpired();
    }
    bool reset = reset_left_ > 0;
    ref.cycle(cycle_);
    if (reset && !was_reset_) {
      ref.reset_begin(cycle_);
      axi.reset_drop();
      apb.reset_drop();
      for (auto& hook : reset_hooks) hook(cycle_);
    }
    if (!reset && was_reset_) ref.reset_end(cycle_);
    was_reset_ = reset;

    for (auto& tick : tickers) tick(cycle_);
    agents.tick(cycle_);

    // the edge that ends a cycle with i_rst_n low starts a reset cycle
    bool reset_cycle = reset_edge_;
    Ports* dut = &ports_;
    dut->i_rst_n = !reset;
    axi.drive(dut, cycle_, reset);
    home.drive(dut, cycle_, reset || reset_cycle);
    apb.drive(dut, cycle_, reset);
    design_->settle(ports_);

    axi.sample(dut, cycle_, reset, reset_cycle);
    home.sample(dut, cycle_, reset, reset_cycle);
    apb.sample(dut, cycle_, reset, reset_cycle);

    design_->edge(ports_);
    if (design_->take_error()) {
      assertion_failures_++;
      log.error(cycle_, "rtl", "assertion or $error/$fatal in the design (see the message above)");
      if (assertion_failures_ >= assertion_limit) {
        log.error(cycle_, "harness", "stopped after %llu cycles with design assertions",
                  static_cast<unsigned long long>(assertion_failures_));
        throw WatchdogExpired();
      }
    }
    if (log.errors() >= error_limit) {
      log.error(cycle_, "harness", "stopped after %d errors", log.errors());
      throw WatchdogExpired();
    }

    axi.update(cycle_);
    home.update(cycle_);
    apb.update(cycle_);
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
      log.error(cycle_, "watchdog", "%s not reached after %llu cycles; %s; %s", what,
                static_cast<unsigned long long>(limit), axi.pending_summary().c_str(),
                home.pending_summary().c_str());
      return false;
    }
    uint64_t progress = std::max(axi.last_progress(), home.last_progress());
    if (!hung_ && cycle_ > progress + hang_limit && cycle_ - start > hang_limit && !in_reset()) {
      hung_ = true;
      log.error(cycle_, "watchdog", "no handshake for %llu cycles while waiting for %s; %s; %s",
                static_cast<unsigned long long>(hang_limit), what, axi.pending_summary().c_str(),
                home.pending_summary().c_str());
      return false;
    }
    step();
  }
  return true;
}

bool Env::drain(uint64_t limit) {
  return run_until([this] { return axi.idle() && home.quiet() && apb.idle() && agents.pending() == 0; }, limit,
                   "drain");
}

void Env::finish() {
  auto& model = ref.model();
  model.set_cycle(cycle_);
  model.end_of_test();
  model.check_memory([this](uint64_t line) {
    bnt_ref::HomeLine out;
    const Line& data = home.memory(line);
    for (int i = 0; i < kLineBytes; i++) out.data[i] = data[i];
    out.poison = home.poisoned(line);
    return out;
  });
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
  if (slverr) *slverr = error;
  return value;
}

bool Env::apb_write(uint32_t addr, uint32_t data, uint8_t strobe) {
  bool done = false;
  bool error = false;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.strobe = strobe;
  op.done = [&](uint64_t, uint32_t, bool err) {
    done = true;
    error = err;
  };
  apb.push(std::move(op));
  run_until([&] { return done; }, 100, "APB write");
  return error;
}

}  // namespace tb
