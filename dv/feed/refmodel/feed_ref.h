#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <unordered_map>
#include <vector>

#include "feed_frame.h"

// usage: set up with write() or the settings structs, pass every frame to frame() with the cycle
// of its last beat, move time on with run_until(), then read records(), requests() and counter().
// where the order is free the model takes this one: within a cycle, register writes, arrivals of
// line A, arrivals of line B, then timer expiries from channel 0 up. a re-examination runs to its
// end right after the event that made it pending, taking line A's head while it starts at or
// below E and line B's otherwise. the channel match falls in the cycle of the frame's last beat,
// and the session check and decision in the decision cycle; the block matches a frame somewhere
// between its first beat and its decision, so a frame around a CH_CTRL write or the end of its
// channel can differ from the block (ERR_CHANNEL against DRAIN, DUPLICATE or CONTROL).

namespace feed_ref {

enum class Mode : uint8_t { off = 0, armed = 1, run = 2, wait = 3, recover = 4, ended = 5 };
const char* mode_name(Mode mode);

constexpr unsigned kHoldDescriptors = 128;
constexpr unsigned kBankCells = 512;
constexpr unsigned kCellBytes = 64;

// register map
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegParam = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegIrqStatus = 0x00c;
constexpr uint32_t kRegIrqEnable = 0x010;
constexpr uint32_t kRegOwnMacLo = 0x014;
constexpr uint32_t kRegOwnMacHi = 0x018;
constexpr uint32_t kRegOwnIp = 0x01c;
constexpr uint32_t kRegOwnPort = 0x020;
constexpr uint32_t kRegGwMacLo = 0x024;
constexpr uint32_t kRegGwMacHi = 0x028;
constexpr uint32_t kRegSkewWindow = 0x02c;
constexpr uint32_t kRegRetxTimeout = 0x030;
constexpr uint32_t kRegRetxLimits = 0x034;
constexpr uint32_t kRegFreeCells = 0x038;
constexpr uint32_t kRegHoldFree = 0x03c;
constexpr uint32_t kRegCounterBase = 0x100;
constexpr uint32_t kRegChannelBase = 0x800;
constexpr uint32_t kChannelStride = 64;
constexpr uint32_t kChCtrl = 0x00;
constexpr uint32_t kChGroupIp = 0x04;
constexpr uint32_t kChGroupPort = 0x08;
constexpr uint32_t kChServerIp = 0x0c;
constexpr uint32_t kChServerPort = 0x10;
constexpr uint32_t kChHoldLimit = 0x14;
constexpr uint32_t kChSession0 = 0x18;
constexpr uint32_t kChSession1 = 0x1c;
constexpr uint32_t kChSession2 = 0x20;
constexpr uint32_t kChStartLo = 0x24;
constexpr uint32_t kChStartHi = 0x28;
constexpr uint32_t kChStatus = 0x30;
constexpr uint32_t kChELo = 0x34;
constexpr uint32_t kChEHi = 0x38;
constexpr uint32_t kFeedId = 0x46440100;

constexpr uint32_t kCtrlCntClr = 1u << 1;
constexpr uint32_t kChEnable = 1u << 0;
constexpr uint32_t kChLearn = 1u << 1;
constexpr uint32_t kChRetx = 1u << 2;

constexpr uint32_t kIrqGap = 1u << 0;
constexpr uint32_t kIrqEnd = 1u << 1;
constexpr uint32_t kIrqOverflow = 1u << 2;
constexpr uint32_t kIrqError = 1u << 3;
constexpr uint32_t kIrqDrained = 1u << 4;

constexpr uint32_t channel_reg(unsigned channel, uint32_t offset) {
  return kRegChannelBase + kChannelStride * channel + offset;
}
constexpr uint32_t counter_reg(unsigned k) { return kRegCounterBase + 8 * k; }

struct GlobalSettings {
  Mac own_mac{};
  Mac gw_mac{};
  uint32_t own_ip = 0;
  uint16_t own_port = 0;
  uint16_t skew_window = 0;
  uint32_t retx_timeout = 0;  // 20 bits
  uint8_t retx_retries = 0;   // 4 bits
  uint16_t retx_max_count = 0;
};

struct ChannelSettings {
  bool enable = false;
  bool learn = false;
  bool retx = false;
  uint32_t group_ip = 0;
  uint16_t group_port = 0;
  uint32_t server_ip = 0;
  uint16_t server_port = 0;
  uint16_t hold_limit = 0;  // 11 bits
  Session session{};
  uint64_t start = 0;
};

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
};

struct RecordOut {
  Record record;
  uint64_t cycle = 0;   // cycle of the decision that sent it
  int64_t frame = -1;   // frame id of a data record
};

struct RequestOut {
  Request request;
  unsigned channel = 0;
  uint64_t cycle = 0;  // cycle of the decision that sent it
};

// final outcome of a frame handed to the model; outcome is count while the packet is held
struct FrameResult {
  unsigned line = 0;
  int channel = -1;
  bool retx = false;
  LineCounter outcome = LineCounter::count;
  uint64_t cycle = 0;  // cycle of the decision
};

struct ChannelView {
  Mode mode = Mode::off;
  uint64_t e = 0;
  std::array<uint64_t, kNumLines> l{};
  std::array<unsigned, kNumLines> held{};  // packets
  unsigned held_cells = 0;
  bool learned = false;
  Session session{};
  std::optional<uint64_t> end;
  unsigned retries = 0;
  std::optional<uint64_t> deadline;
};

class Model {
public:
  struct Options {
    uint64_t latency = 4;      // cycles from a frame's last beat to its decision
    bool model_cells = false;  // drop as OVF_CELLS when held cells leave too few in the bank
    bool keep_payload = true;  // data records carry their payload
  };

  Model();
  explicit Model(const Options& options);

  // block reset at cycle: every register, counter, channel and pending frame is cleared
  void reset(uint64_t cycle = 0);
  // a line discarded at least one beat after reset
  void resync(unsigned line);

  // apb; cycle is the access cycle, earlier events are taken first
  ApbResult write(uint32_t addr, uint32_t data, uint64_t cycle);
  ApbResult read(uint32_t addr, uint64_t cycle);
  void set_global(const GlobalSettings& settings, uint64_t cycle);
  // every channel register, CH_CTRL last
  void set_channel(unsigned channel, const ChannelSettings& settings, uint64_t cycle);
  void set_ctrl(unsigned channel, bool enable, bool learn, bool retx, uint64_t cycle);

  // a received frame, with the cycle of its tlast beat; returns the frame id
  int64_t frame(unsigned line, const Frame& frame, uint64_t last_beat);
  int64_t frame(unsigned line, const FrameSpec& spec, uint64_t last_beat);

  // take every event up to and including cycle
  void run_until(uint64_t cycle);
  uint64_t now() const { return now_; }
  // next cycle with a scheduled event, if any
  std::optional<uint64_t> next_event() const;

  // expected outputs
  const std::vector<RecordOut>& records(unsigned channel) const { return records_[channel]; }
  std::vector<RecordOut> take_records(unsigned channel);
  const std::vector<RequestOut>& requests() const { return requests_; }
  std::vector<RequestOut> take_requests();
  uint64_t counter(unsigned k) const { return counters_[k]; }
  uint64_t counter(unsigned line, LineCounter c) const { return counters_[counter_index(line, c)]; }
  uint64_t counter(GlobalCounter c) const { return counters_[counter_index(c)]; }
  // REC_STALL and SEQ_STALL depend on cycle timing and stay 0 here
  static bool counter_modelled(unsigned k);
  uint32_t irq_status() const { return irq_status_; }
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }

  const FrameResult& result(int64_t frame) const { return results_[static_cast<size_t>(frame)]; }
  size_t frames() const { return results_.size(); }
  ChannelView channel(unsigned channel) const;
  unsigned held_cells(unsigned line) const { return bank_cells_[line]; }
  unsigned held_packets(unsigned line) const { return hold_used_[line]; }
  const GlobalSettings& global() const { return global_; }
  const ChannelSettings& settings(unsigned channel) const { return channels_[channel].settings; }

private:
  struct Held {
    uint64_t s = 0;
    uint64_t n = 0;
    uint16_t count = 0;
    unsigned cells = 0;
    int64_t frame = -1;
    Bytes payload;
  };

  struct Channel {
    ChannelSettings settings;
    Mode mode = Mode::off;
    uint64_t e = 0;
    std::array<uint64_t, kNumLines> l{};
    Session session{};
    bool learned = false;
    std::optional<uint64_t> end;
    std::array<std::deque<Held>, kNumLines> held;
    unsigned held_cells = 0;
    unsigned retries = 0;
    std::optional<uint64_t> deadline;
    // turnings off, so that a frame matched before one is drained
    uint64_t epoch = 0;
  };

  struct Arrival {
    unsigned line = 0;
    Frame frame;
    int64_t id = -1;
    // matched at the last beat, decided at decide_at
    bool matched = false;
    uint64_t decide_at = 0;
    Parsed parsed;
    unsigned channel = 0;
    bool retx = false;
    uint64_t epoch = 0;
  };

  void step(uint64_t until);
  void match(Arrival& arrival);
  void arrive(Arrival& arrival);
  void expire(unsigned channel);
  void settle(unsigned channel, bool advanced);
  bool reexamine(unsigned channel);
  void forward(unsigned channel, unsigned line, bool retx, uint64_t s, uint16_t count, const Bytes& payload,
               int64_t frame);
  void definite_gap(unsigned channel);
  void report_gap(unsigned channel);
  void send_request(unsigned channel);
  void check_end(unsigned channel);
  uint64_t gap_end(const Channel& ch) const;
  void free_held(unsigned channel, LineCounter outcome);
  void arm(unsigned channel);
  void turn_off(unsigned channel);
  void outcome(int64_t frame, unsigned line, LineCounter counter);
  void count(unsigned line, LineCounter counter) { counters_[counter_index(line, counter)]++; }
  void count(GlobalCounter counter, uint64_t amount = 1) { counters_[counter_index(counter)] += amount; }
  bool takes_frames(const Channel& ch) const;
  ApbResult access(uint32_t addr, uint32_t data, bool write);
  uint32_t channel_status(const Channel& ch) const;

  Options options_;
  uint64_t now_ = 0;
  GlobalSettings global_;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t held_word_ = 0;
  std::array<Channel, kNumChannels> channels_;
  std::array<uint64_t, kNumCounters> counters_{};
  std::array<unsigned, kNumLines> bank_cells_{};
  std::array<unsigned, kNumLines> hold_used_{};
  std::multimap<std::pair<uint64_t, unsigned>, Arrival> pending_;
  std::array<std::vector<RecordOut>, kNumChannels> records_;
  std::vector<RequestOut> requests_;
  std::vector<FrameResult> results_;
};

// checks any record stream against the rules of the records section, channel by channel
class StreamChecker {
public:
  // where a channel's sequence space starts (CH_START, or the S of a learning channel's first
  // packet); without it the first record of the channel sets it. Also starts a new session.
  void start(unsigned channel, uint64_t e);
  // what was sent for a message; compared where a record carries it
  void sent(unsigned channel, uint64_t seq, const Bytes& message);
  void sent_packet(unsigned channel, uint64_t seq, const std::vector<Bytes>& messages);
  // or a rule for the contents, such as message_for
  void set_contents(std::function<bool(unsigned channel, uint64_t seq, const Bytes& message)> rule) {
    contents_ = std::move(rule);
  }

  // one record of a channel, in the order in which it left the block
  bool record(const Record& record);
  // no end record is missing where one is expected
  bool expect_ended(unsigned channel);

  bool ok() const { return errors_.empty(); }
  const std::vector<std::string>& errors() const { return errors_; }  // first 100 kept
  uint64_t error_count() const { return error_count_; }
  std::optional<uint64_t> next(unsigned channel) const { return state_[channel].next; }
  uint64_t delivered(unsigned channel) const { return state_[channel].delivered; }
  uint64_t lost(unsigned channel) const { return state_[channel].lost; }
  bool ended(unsigned channel) const { return state_[channel].ended; }

private:
  struct State {
    std::optional<uint64_t> next;
    bool ended = false;
    uint64_t delivered = 0;
    uint64_t lost = 0;
    std::unordered_map<uint64_t, uint64_t> sent;  // seq -> hash of the message
    size_t prune_at = 1u << 16;
  };

  bool fail(unsigned channel, const std::string& what);
  static uint64_t hash(const Bytes& message);

  std::array<State, kNumChannels> state_;
  std::function<bool(unsigned, uint64_t, const Bytes&)> contents_;
  std::vector<std::string> errors_;
  uint64_t error_count_ = 0;
};

}  // namespace feed_ref
