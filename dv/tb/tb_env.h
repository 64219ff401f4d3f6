#pragma once

#include <functional>
#include <memory>

#include "tb_agents.h"
#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_home.h"
#include "tb_ports.h"
#include "tb_ref.h"


namespace tb {

struct RunOptions {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 0;  // 0: the test's own size
  bool full = false;    // requirement-size run
  bool sweep = false;
  bool verbose = false;
  std::vector<std::string> plusargs;
};

struct WatchdogExpired {};

class Env {
 public:
  explicit Env(const RunOptions& options);
  ~Env();

  Log log;
  RefAdapter ref;
  Home home;
  AxiMaster axi;
  ApbMaster apb;
  Agents agents;
  Rng rng;

  uint64_t cycle() const { return cycle_; }
  const Ports& ports() const { return ports_; }
  const RunOptions& options() const { return options_; }

  // cycle hooks, called before the inputs are driven
  std::vector<std::function<void(uint64_t)>> tickers;
  std::vector<std::function<void(uint64_t)>> reset_hooks;

  void step(uint64_t cycles = 1);
  // holds i_rst_n low for the given cycles
  void reset(int cycles);
  void assert_reset(int cycles);
  bool in_reset() const { return reset_left_ > 0; }

  // steps until done() holds or the watchdog ends the wait
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  // steps until every transfer is answered and the home is quiet
  bool drain(uint64_t limit);
  // end of test: model's outstanding checks and final memory image
  void finish();

  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF);

  uint64_t hang_limit = 20000;
  uint64_t watchdog_limit = 1000000;
  uint64_t assertion_limit = 10;
  int error_limit = 2000;
  std::vector<std::string> notes;
  uint64_t assertion_failures() const { return assertion_failures_; }

 private:
  RunOptions options_;
  std::unique_ptr<Design> design_;
  Ports ports_;
  uint64_t cycle_ = 0;
  int reset_left_ = 0;
  bool was_reset_ = false;
  bool reset_edge_ = false;
  uint64_t assertion_failures_ = 0;
  bool hung_ = false;
};

}  // namespace tb
