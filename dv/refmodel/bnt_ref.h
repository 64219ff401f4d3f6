#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <iosfwd>
#include <map>
#include <optional>
#include <string>
#include <vector>

namespace bnt_ref {

constexpr unsigned kLineBytes = 64;
constexpr unsigned kNumWindows = 8;
constexpr uint64_t kFullMask = ~uint64_t{0};

using Line = std::array<uint8_t, kLineBytes>;
using Mask = uint64_t;  // bit j is byte j of the line

// axi encodings
constexpr uint8_t kBurstFixed = 0;
constexpr uint8_t kBurstIncr = 1;
constexpr uint8_t kBurstWrap = 2;
constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;

// awuser fields
constexpr unsigned kUserStash = 0;
constexpr unsigned kUserCoreLsb = 1;
constexpr unsigned kUserRelaxed = 7;

// AW or AR as accepted (user is AWUSER, ignored for AR)
struct Addr {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 6;
  uint8_t burst = kBurstIncr;
  uint8_t user = 0;
};

struct WBeat {
  Line data{};
  Mask strb = 0;
  bool poison = false;
  bool last = false;
};

struct RBeat {
  uint8_t id = 0;
  Line data{};
  uint8_t resp = kRespOkay;
  bool last = false;
};

enum class WdOp : uint8_t { wb = 0, wr_stash = 1 };

// write-data message accepted by the home
struct WdMsg {
  WdOp op = WdOp::wb;
  uint8_t tag = 0;
  uint64_t laddr = 0;  // line address (byte address >> 6)
  Mask be = 0;
  uint8_t core = 0;
  bool poison = false;
  Line data{};
};

// contents of one line in the home's memory
struct HomeLine {
  Line data{};
  bool poison = false;
};

// stash steering window, base and limit in whole lines
struct Window {
  bool en = false;
  uint8_t core = 0;
  uint64_t base = 0;
  uint64_t limit = 0;
};

enum class Check : unsigned {
  axi_use,    // harness-side misuse: W without AW, bad len/last, transfer during reset
  wd_match,   // write-data message matches no outstanding segment (data, byte enables)
  wd_twice,   // message repeats a segment already posted
  wd_outside, // bytes outside the strobes written (be too wide, or full line not equal to old data)
  wd_order,   // visibility order on one ID, allocation order on one line
  wd_poison,  // message poison
  wd_stash,   // WR_STASH versus WB choice and target core
  b_resp,     // B order, timing and BRESP
  r_data,     // R order, data, RRESP and RLAST
  rd_order,   // home answered a bridge read before the same-ID write it follows was posted
  home_state, // home's reported line state differs from the model's mirror
  mem_final,  // final memory image
  poison_final,
  lost,       // segment, B or R still outstanding at end of test
  count
};

constexpr unsigned kNumChecks = static_cast<unsigned>(Check::count);
const char* check_name(Check c);

struct Stats {
  std::array<uint64_t, kNumChecks> checked{};
  std::array<uint64_t, kNumChecks> failed{};
  uint64_t aw = 0, w = 0, b = 0, ar = 0, r = 0;
  uint64_t segments = 0, posted = 0, stashed = 0, dropped_by_reset = 0;
  uint64_t ext_writes = 0, resets = 0;
  uint64_t unchecked_bytes = 0;  // R bytes whose value was never known to the model
};

class Model {
public:
  Model();

  // every failure is passed here as well as recorded (default: none)
  std::function<void(const std::string&)> on_error;

  // time stamp for the events that follow; call once per clock. Events of one cycle count as
  // concurrent where the order is free. Within a cycle, report W beats before write data.
  void set_cycle(uint64_t cycle);

  // configuration (register reset values apply at construction and at reset_assert)
  void set_stash_enable(bool en);
  void set_window(unsigned index, const Window& window);
  // APB write as completed at the port; only CTRL and the window registers matter here
  void apb_write(uint16_t offset, uint32_t data, uint8_t strobe = 0xF);

  // axi device port, at the handshake (W beats follow AW order, and may precede their AW)
  bool aw(const Addr& a);
  bool w(const WBeat& beat);
  bool b(uint8_t id, uint8_t resp);
  bool ar(const Addr& a);
  bool r(const RBeat& beat);

  // host port: write-data handshake; before is the home's line just before it applies the message
  bool hp_write(const WdMsg& msg, const HomeLine& before);
  bool hp_write(const WdMsg& msg);  // same, from the model's own mirror of the home
  // the home answers a bridge RD_ONCE of laddr with this line (RD_DATA contents)
  bool home_read(uint64_t laddr, const HomeLine& now);
  // any other fact about the home's current line (snooped data, directory dump)
  bool home_state(uint64_t laddr, const HomeLine& now);
  // another agent's write applied at the home; be == kFullMask is a full-line write
  bool external_write(uint64_t laddr, const Line& data, Mask be, bool poison = false);

  // initial memory, asked once per line on first use (default: unknown until reported)
  void set_initial_memory(std::function<HomeLine(uint64_t laddr)> initial);

  // bridge reset: every segment not yet posted may be lost, outstanding B and R are dropped
  void reset_assert();
  void reset_release();

  // end of test: every burst answered, every segment posted, every read returned
  bool end_of_test();
  // final image: home(laddr) returns the home's line; checks every line the model has seen
  bool check_memory(const std::function<HomeLine(uint64_t laddr)>& home);

  // queries for the harness
  std::vector<uint64_t> lines_written() const;           // lines with a posted bridge segment
  std::vector<uint64_t> lines_at_risk() const;           // lines with a segment that reset could still drop
  bool line_at_risk(uint64_t laddr) const;
  std::vector<uint8_t> byte_candidates(uint64_t addr) const;  // allowed final values of one byte
  bool mirror(uint64_t laddr, HomeLine& line, Mask& known, bool& poison_known) const;
  std::optional<uint8_t> stash_target(uint64_t laddr, uint8_t awuser) const;  // with the current setup

  // results
  bool ok() const { return error_count_ == 0; }
  uint64_t error_count() const { return error_count_; }
  const std::vector<std::string>& errors() const { return errors_; }  // first 1000 kept
  const Stats& stats() const { return stats_; }
  void print_stats(std::ostream& os) const;

private:
  struct Seg {
    uint8_t id = 0;
    int burst = -1;
    uint64_t laddr = 0;
    bool relaxed = false;
    std::vector<std::optional<uint8_t>> targets;  // stash core at AW, plus any setting changed before it posts
    Mask strb = 0;  // bytes written (strobes within lanes)
    Line data{};
    bool wpoison = false;
    unsigned beats = 0, beats_seen = 0;
    uint64_t aw_seq = 0, post_seq = 0, post_cycle = 0;
    size_t state = 0;  // line state it produced once posted
    bool posted = false, lost = false;
  };
  struct Burst {
    Addr a;
    uint64_t aw_seq = 0;
    std::vector<int> segs;
    std::vector<std::pair<int, Mask>> beat_seg;  // per beat: segment and lanes
    unsigned beats_seen = 0;
    bool poison = false, answered = false, lost = false;
  };
  struct RSeg {
    uint64_t laddr = 0;
    std::vector<int> must_see;     // same-ID segments accepted before the AR on this line
    std::vector<int64_t> sources;  // versions consistent with the beats so far
    unsigned beats = 0, beats_seen = 0;
  };
  struct RBurst {
    Addr a;
    uint64_t ar_cycle = 0, ar_seq = 0;
    std::vector<RSeg> segs;
    std::vector<int> beat_seg;  // per beat: line read
    unsigned beats_seen = 0;
    bool lost = false;
  };
  struct State {           // the home's line after each write, oldest first
    uint64_t seq = 0, cycle = 0;
    Line data{};
    Mask known = 0;
    bool poison = false, poison_known = false;
    int seg = -1;  // bridge segment that wrote it
  };
  struct Writer {          // accepted write, for the final candidate sets
    int seg = -1;          // -1 for another agent
    uint8_t id = 0;
    uint64_t start = 0, end = 0;
    Mask be = 0;
    Line data{};
  };
  struct LineRec {
    std::vector<State> states;
    std::vector<Writer> writers;
    std::vector<int> open;  // segments not posted and not lost
  };

  bool fail(Check c, const std::string& what);
  bool pass(Check c);
  LineRec& line_rec(uint64_t laddr);
  const LineRec* find_line(uint64_t laddr) const;
  bool backfill(LineRec& rec, uint64_t laddr, const HomeLine& now, const char* where);
  void take_beat(const WBeat& beat);
  void apply(LineRec& rec, const Line& data, Mask be, bool full, bool poison, int seg);
  int match_level(const Seg& s, const WdMsg& msg, const State& old) const;
  std::vector<uint8_t> candidates(const LineRec& rec, unsigned byte) const;
  bool write(const WdMsg& msg, const HomeLine* before);
  std::string seg_name(int seg) const;
  std::string match_error(const Seg& s, const WdMsg& msg, const State& old) const;
  bool in_reset_check(const char* what);

  uint64_t cycle_ = 0;
  uint64_t seq_ = 0;
  bool in_reset_ = false;
  struct Config {
    bool stash_en = true;
    std::array<Window, kNumWindows> windows{};
  };
  std::optional<uint8_t> resolve(const Config& config, uint64_t laddr, uint8_t awuser) const;
  void config_changing();
  void config_changed();

  Config config_;
  Config cycle_config_;  // setting at the start of the cycle of the last change
  uint64_t config_cycle_ = ~uint64_t{0};
  uint32_t ctrl_reg_ = 1;
  std::function<HomeLine(uint64_t)> initial_;
  std::array<std::array<uint32_t, 5>, kNumWindows> win_regs_{};

  std::vector<Seg> segs_;
  std::vector<Burst> bursts_;
  std::vector<RBurst> rbursts_;
  std::map<uint8_t, std::deque<int>> chain_;    // id -> segments not yet posted, chain order
  std::map<uint8_t, std::deque<int>> b_queue_;  // id -> bursts waiting for B
  std::deque<int> w_queue_;                     // bursts still taking W beats
  std::deque<WBeat> w_early_;                   // beats seen before their AW
  std::deque<int> r_queue_;                     // reads in AR order
  std::map<uint64_t, LineRec> lines_;

  Stats stats_;
  uint64_t error_count_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace bnt_ref
