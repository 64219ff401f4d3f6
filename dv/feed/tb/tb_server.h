#pragma once

#include <functional>

#include "tb_check.h"

namespace feedtb {

struct ServerPolicy {
  bool silent = false;
  uint64_t latency = 2000;
  // percent of requests never answered, answers lost whole, and answers cut short
  double lose_request = 0;
  double lose_answer = 0;
  double partial = 0;
  // most messages in one answer packet; 0 fills each packet
  int split = 0;
  // line of the answers, -1 for either at random
  int line = -1;
};

struct RequestSeen {
  uint64_t cycle = 0;
  int channel = -1;
  uint64_t first = 0;
  uint16_t count = 0;
};

// retransmission server behind the transmit port
class Server {
 public:
  Server(Log& log, const Settings& settings, const Streams& streams, const RecordChecker& checker, uint64_t seed)
      : log_(log), settings_(settings), streams_(streams), checker_(checker), rng_(seed) {}

  ServerPolicy policy;
  std::function<void(int line, const PacketPlan& plan, uint64_t not_before_units)> send;
  std::function<void(const RequestSeen& request)> on_request;

  void take(const Packet& packet);
  // the furthest message the exchange has sent for a channel
  void offered(int channel, uint64_t end) { offered_[channel] = std::max(offered_[channel], end); }
  void forget(int channel) { offered_[channel] = 0; }

  std::vector<RequestSeen> seen;
  uint64_t answered_messages = 0;

 private:
  int channel_of(uint32_t ip, uint16_t port) const;

  Log& log_;
  const Settings& settings_;
  const Streams& streams_;
  const RecordChecker& checker_;
  Rng rng_;
  std::array<uint64_t, kNumChannels> offered_{};
};

}  // namespace feedtb
