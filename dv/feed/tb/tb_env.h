#pragma once

#include <functional>
#include <memory>

#include "feed_ref.h"
#include "tb_apb.h"
#include "tb_check.h"
#include "tb_line.h"
#include "tb_server.h"
#include "tb_settings.h"
#include "tb_stream.h"

namespace feedtb {

struct RunOptions {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 0;
  bool full = false;
  bool verbose = false;
  // the reference model in place of the RTL, to check the harness itself
  bool reference = false;
  // design assertions and errors counted without stopping the run
  bool keep_going = false;
  std::vector<std::string> plusargs;
};

struct WatchdogExpired {};

using Counters = std::array<uint64_t, kNumCounters>;

// outcomes that the harness knows from the frames alone, since reset or CNT_CLR
struct Ledger {
  uint64_t line[kNumLines][kLineCounters] = {};
  // data packets taken by a channel, which end as RECORD, DUPLICATE, OVF_* or DRAIN
  uint64_t taken[kNumLines] = {};
  uint64_t requests = 0;
};

struct Accounting {
  // ERR_CHANNEL, ERR_SESSION, CONTROL and RETX follow from the settings alone
  bool channels_static = true;
  std::vector<int> zero;
  // counters compared with a value of the test
  std::vector<std::pair<int, uint64_t>> exact;
  // a gap may still be open at the end, so cells may be held
  bool allow_held = false;
  // the reference model's counters, and its records and requests, where timing makes them exact
  bool model_counters = true;
  bool model_records = true;
  // no comparison with the model once frames were dropped for want of cells, whose timing it
  // does not follow
  bool model_unless_overflow = false;
  // copies that end together may be forwarded from either line, so RECORD and DUPLICATE are
  // compared summed over both lines and a record's line is not compared
  bool model_lines_free = false;
};

class Env {
 public:
  explicit Env(const RunOptions& options);
  ~Env();

  Log log;
  Rng rng;
  Settings settings;
  Streams streams;
  ApbMaster apb;
  LineDriver lines[kNumLines];
  StreamMonitor records;
  StreamMonitor requests;
  RecordChecker checker;
  Server server;
  Ledger ledger;
  Accounting accounting;
  std::vector<SentFrame> frames;
  fr::Model model;
  std::vector<std::function<void(const SentFrame& frame)>> frame_hooks;

  uint64_t cycle() const { return cycle_; }
  const RunOptions& options() const { return options_; }
  const Ports& pins() const { return pins_; }

  // before the inputs are driven, and after the edge
  std::vector<std::function<void(uint64_t)>> tickers;
  std::vector<std::function<void(uint64_t)>> reset_hooks;

  void step(uint64_t cycles = 1);
  void reset(int cycles);
  void assert_reset(int cycles) { reset_left_ = cycles; }
  bool in_reset() const { return reset_left_ > 0; }
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);

  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data);
  uint64_t read_counter(int k);
  Counters read_counters();

  void program_globals();
  void program_channel(int channel);
  void write_ctrl(int channel);
  int channel_mode(int channel);
  uint64_t channel_e(int channel);

  // reset, one frame per line to resynchronise, and the global settings
  void start();
  // programs a channel and arms it at its start, or learning its session
  void enable(int channel, bool learn = false, bool retx = false);
  void disable(int channel);
  // a frame on a line; answer frames share the line with the feed
  int send(int line, const PacketPlan& plan, uint64_t not_before_units = 0, bool answer = false);
  fr::Frame build(const PacketPlan& plan) const;
  void clear_counters();
  bool lines_idle() const { return lines[0].idle() && lines[1].idle(); }
  // lines idle, then the block idle: every cell and descriptor free, records drained
  bool wait_idle(uint64_t limit);
  // counters, free cells and channel state against the harness's own account
  void finish();
  // counters against the reference model at a quiet point of a test
  void check_model();

  uint64_t watchdog_limit = 1000000;
  uint64_t assertion_limit = 10;
  int error_limit = 2000;
  std::vector<std::string> notes;
  uint64_t design_errors() const { return design_errors_; }
  Counters last_counters{};

 private:
  RunOptions options_;
  std::unique_ptr<Design> design_;
  Ports pins_;
  uint64_t cycle_ = 0;
  int reset_left_ = 0;
  bool was_reset_ = false;
  bool reset_edge_ = false;
  uint64_t design_errors_ = 0;
  bool cleared_ = false;
  std::array<size_t, kNumChannels> model_records_base_{};
  size_t model_requests_base_ = 0;
  size_t requests_base_ = 0;

  void frame_started(const TxFrame& frame, uint64_t cycle);
  void frame_ended(const TxFrame& frame, uint64_t cycle, bool counted);
  void account(SentFrame& sent);
  void compare_model(const Counters& counters);
};

}  // namespace feedtb
