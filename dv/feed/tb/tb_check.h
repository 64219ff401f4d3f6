#pragma once

#include <functional>
#include <map>
#include <tuple>

#include "tb_feed.h"
#include "tb_settings.h"
#include "tb_stream.h"

namespace feedtb {

std::vector<fr::Beat> library_beats(const Packet& packet);

struct Track {
  bool armed = false;
  bool learn = false;
  bool started = false;
  bool ended = false;
  uint64_t e = 0;
  Session session{};
  uint64_t data = 0;
  uint64_t gaps = 0;
  uint64_t lost = 0;
  uint64_t last_cycle = 0;
};

// per channel: records tile the sequence space in order from the first E, payloads match
class RecordChecker {
 public:
  RecordChecker(Log& log, const Streams& streams) : log_(log), streams_(streams) {}

  bool allow_gaps = true;
  std::function<void(const fr::Record& record, const Packet& packet)> on_record;

  void arm(int channel, uint64_t e, const Session& session);
  void arm_learn(int channel, const Session& session);
  void disarm(int channel) { tracks[channel].armed = false; }
  void sent(const SentFrame& frame);
  void take(const Packet& packet);
  void clear_totals();

  std::array<Track, kNumChannels> tracks;
  uint64_t data_records = 0;
  uint64_t gap_records = 0;
  uint64_t end_records = 0;
  uint64_t lost_messages = 0;
  uint64_t records_from[kNumLines] = {0, 0};
  uint64_t retx_records = 0;

  // last input beat to header beat of every data record
  uint64_t latency_worst = 0;
  uint64_t latency_sum = 0;
  uint64_t latency_count = 0;
  std::vector<uint64_t> latencies;
  bool keep_latencies = false;

  // record headers of every channel in the order they left, for the reference model
  std::array<std::vector<fr::Record>, kNumChannels> history;
  std::array<std::vector<uint64_t>, kNumChannels> history_cycles;

 private:
  using Key = std::tuple<int, int, bool, uint64_t, uint16_t>;
  Log& log_;
  const Streams& streams_;
  std::map<Key, std::vector<uint64_t>> sent_;
};

}  // namespace feedtb
