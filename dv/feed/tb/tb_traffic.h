#pragma once

#include "tb_env.h"

namespace feedtb {

struct TrafficConfig {
  std::vector<int> channels;
  uint64_t packets = 1000;
  int min_messages = 1;
  int max_messages = 20;
  int rate_percent = 100;
  // percent of packets lost on line A only, on line B only, and on both
  double loss_a = 0;
  double loss_b = 0;
  double loss_both = 0;
  // cycles by which line B trails line A (negative: A trails), wandering by up to drift
  int64_t skew = 0;
  int64_t drift = 0;
  double heartbeat_percent = 0;
  // VLAN tags, IPv4 options and padding at random
  bool shapes = false;
  // percent of packets per error class whose copy on one line is faulty
  double fault_percent = 0;
  bool carried[kNumLines] = {true, true};
};

struct LostPacket {
  int channel;
  uint64_t seq;
  uint64_t end;
};

// the exchange: packets of several channels at a share of the input contract, copied onto
// both lines with losses, faults and skew
class Traffic {
 public:
  Traffic(Env& env, const TrafficConfig& config);

  void step(uint64_t cycles = 1);
  // steps until every packet has left both lines
  bool run(uint64_t limit);
  bool done() const { return generated >= config.packets && env_.lines_idle(); }
  // an end packet of every channel on both lines
  void end_sessions();
  // the exchange time of the next packet, in wire units
  uint64_t now_units() const { return clock_; }

  TrafficConfig config;
  std::array<uint64_t, kNumChannels> next{};
  uint64_t generated = 0;
  uint64_t lost_a = 0;
  uint64_t lost_b = 0;
  uint64_t lost_both = 0;
  uint64_t faulty[kNumLines] = {0, 0};
  uint64_t messages = 0;
  std::vector<LostPacket> common;

 private:
  void top_up();
  void emit();
  size_t frame_bytes(const PacketPlan& plan) const;

  Env& env_;
  Rng rng_;
  uint64_t clock_ = 0;
  int64_t skew_now_ = 0;
};

fr::Fault fault_of_class(int counter, Rng& rng);

}  // namespace feedtb
