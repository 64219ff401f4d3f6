#include "tb_traffic.h"

namespace feedtb {

fr::Fault fault_of_class(int counter, Rng& rng) {
  using F = fr::Fault;
  switch (counter) {
    case kErrTuser: return F::tuser;
    case kErrProto: return std::array<F, 3>{F::not_ipv4, F::not_udp, F::two_tags}[rng.below(3)];
    case kErrIpv4: return std::array<F, 3>{F::bad_version, F::short_ihl, F::bad_checksum}[rng.below(3)];
    case kErrFrag: return std::array<F, 2>{F::more_fragments, F::fragment_offset}[rng.below(2)];
    case kErrLength: return std::array<F, 4>{F::too_long, F::too_short, F::udp_length, F::truncated}[rng.below(4)];
    case kErrChannel: return F::no_channel;
    case kErrSession: return F::wrong_session;
    default: return F::none;
  }
}

Traffic::Traffic(Env& env, const TrafficConfig& config_in) : config(config_in), env_(env), rng_(env.rng.next()) {
  for (int c = 0; c < kNumChannels; c++) next[c] = env.settings.channels[c].start;
  clock_ = (env.cycle() + 4) * kWireUnit;
  skew_now_ = config.skew;
}

size_t Traffic::frame_bytes(const PacketPlan& plan) const {
  size_t payload = 0;
  if (plan.data()) {
    for (uint64_t seq = plan.seq; seq < plan.end(); seq++) payload += 2 + env_.streams.length(plan.channel, seq);
  }
  size_t bytes = 14 + (plan.vlan ? 4 : 0) + 4 * static_cast<size_t>(plan.ihl) + 8 + 20 + payload + plan.padding;
  return std::max<size_t>(bytes, 60);
}

void Traffic::emit() {
  PacketPlan plan;
  plan.channel = config.channels[rng_.below(config.channels.size())];
  plan.seq = next[plan.channel];
  if (config.shapes) {
    if (rng_.below(2)) plan.vlan = static_cast<uint16_t>(rng_.below(4096));
    plan.ihl = static_cast<uint8_t>(rng_.below(3) ? 5 : rng_.range(6, 15));
    plan.padding = rng_.below(4) ? 0 : rng_.below(24);
  }
  if (rng_.percent(config.heartbeat_percent)) {
    plan.count = kHeartbeat;
  } else {
    int want = rng_.range(config.min_messages, config.max_messages);
    plan.count = env_.streams.fit(plan.channel, plan.seq, want, max_payload(plan.ihl));
    next[plan.channel] += plan.count;
    messages += plan.count;
  }

  // losses, then at most one faulty copy of a packet that both lines carry
  bool on[kNumLines] = {config.carried[0], config.carried[1]};
  if (rng_.percent(config.loss_both)) {
    on[0] = on[1] = false;
    lost_both++;
    if (plan.data()) common.push_back({plan.channel, plan.seq, plan.end()});
  } else if (rng_.percent(config.loss_a)) {
    on[0] = false;
    lost_a++;
  } else if (rng_.percent(config.loss_b)) {
    on[1] = false;
    lost_b++;
  }
  int faulty_line = -1;
  fr::Fault fault = fr::Fault::none;
  if (on[0] && on[1] && config.fault_percent > 0) {
    static const int classes[] = {kErrTuser, kErrProto, kErrIpv4, kErrFrag, kErrLength, kErrChannel, kErrSession};
    // a learning channel would take another session from its first packet
    bool learning = env_.settings.channels[plan.channel].learn;
    for (int counter : classes) {
      if (counter == kErrSession && learning) continue;
      if (fault == fr::Fault::none && rng_.percent(config.fault_percent)) {
        fault = fault_of_class(counter, rng_);
        faulty_line = static_cast<int>(rng_.below(2));
      }
    }
  }

  if (config.drift > 0) {
    skew_now_ += static_cast<int64_t>(rng_.below(3)) - 1;
    skew_now_ = std::max(config.skew - config.drift, std::min(config.skew + config.drift, skew_now_));
  }
  uint64_t delay[kNumLines] = {skew_now_ < 0 ? static_cast<uint64_t>(-skew_now_) : 0,
                               skew_now_ > 0 ? static_cast<uint64_t>(skew_now_) : 0};
  // a faulty copy can be longer than the good one, and the packet's wire slot is the longer,
  // so the skew between the lines stays fixed
  size_t longest = frame_bytes(plan);
  for (int l = 0; l < kNumLines; l++) {
    if (!on[l]) continue;
    PacketPlan copy = plan;
    if (l == faulty_line) {
      copy.fault = fault;
      faulty[l]++;
    }
    longest = std::max(longest, env_.build(copy).bytes.size());
    env_.send(l, copy, clock_ + delay[l] * kWireUnit);
  }
  clock_ += wire_units(longest) * 100 / static_cast<uint64_t>(config.rate_percent);
  generated++;
}

void Traffic::top_up() {
  // the exchange runs ahead of the lines by a few dozen packets
  while (generated < config.packets) {
    size_t queued = SIZE_MAX;
    for (int l = 0; l < kNumLines; l++) {
      if (config.carried[l]) queued = std::min(queued, env_.lines[l].queued());
    }
    bool behind = clock_ < (env_.cycle() + 64) * kWireUnit;
    if (queued >= 48 && !behind) break;
    if (queued >= 400) break;
    emit();
  }
}

void Traffic::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    top_up();
    env_.step();
  }
}

bool Traffic::run(uint64_t limit) {
  uint64_t begin = env_.cycle();
  while (!done()) {
    if (env_.cycle() - begin >= limit) {
      env_.log.error(env_.cycle(), "traffic", "%llu of %llu packets generated, lines still busy after %llu cycles",
                     static_cast<unsigned long long>(generated), static_cast<unsigned long long>(config.packets),
                     static_cast<unsigned long long>(limit));
      return false;
    }
    step();
  }
  return true;
}

void Traffic::end_sessions() {
  for (int c : config.channels) {
    PacketPlan plan;
    plan.channel = c;
    plan.seq = next[c];
    plan.count = kEndOfSession;
    uint64_t at = std::max(clock_, env_.cycle() * kWireUnit);
    for (int l = 0; l < kNumLines; l++) env_.send(l, plan, at);
    clock_ = at + wire_units(frame_bytes(plan));
  }
}

}  // namespace feedtb
