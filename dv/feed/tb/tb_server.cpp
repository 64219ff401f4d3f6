#include "tb_server.h"

namespace feedtb {

int Server::channel_of(uint32_t ip, uint16_t port) const {
  for (int c = 0; c < kNumChannels; c++) {
    const ChannelSettings& channel = settings_.channels[c];
    if (channel.server_ip == ip && channel.server_port == port) return c;
  }
  return -1;
}

void Server::take(const Packet& packet) {
  uint64_t cycle = packet.first_cycle;
  if (packet.beats.size() != 1) {
    log_.error(cycle, "requests", "request of %zu beats", packet.beats.size());
    return;
  }
  fr::Request request;
  fr::Beat beat = library_beats(packet)[0];
  for (const auto& fault : fr::parse_request(beat, request))
    log_.error(cycle, "requests", "%s", fault.c_str());
  std::string what = fr::describe(request);

  if (fr::mac_value(request.dst_mac) != settings_.gw_mac || fr::mac_value(request.src_mac) != settings_.own_mac)
    log_.error(cycle, "requests", "MAC addresses differ from GW_MAC and OWN_MAC: %s", what.c_str());
  if (request.src_ip != settings_.own_ip || request.src_port != settings_.own_port)
    log_.error(cycle, "requests", "source differs from OWN_IP and OWN_PORT: %s", what.c_str());
  int channel = channel_of(request.dst_ip, request.dst_port);
  RequestSeen seen_now{cycle, channel, request.first, request.count};
  seen.push_back(seen_now);
  if (channel < 0) {
    log_.error(cycle, "requests", "no channel has this server: %s", what.c_str());
    return;
  }
  const ChannelSettings& settings = settings_.channels[channel];
  const Track& track = checker_.tracks[channel];
  if (!settings.enable || !settings.retx)
    log_.error(cycle, "requests", "channel %d does not ask for retransmissions: %s", channel, what.c_str());
  if (request.session != track.session)
    log_.error(cycle, "requests", "channel %d session %s: %s", channel, fr::session_text(track.session).c_str(),
               what.c_str());
  if (request.count == 0 || request.count > settings_.max_count())
    log_.error(cycle, "requests", "count outside 1 to %d: %s", settings_.max_count(), what.c_str());
  if (track.started && request.first < track.e)
    log_.error(cycle, "requests", "asks for messages before the delivered E %llu: %s",
               static_cast<unsigned long long>(track.e), what.c_str());
  if (request.first + request.count > offered_[channel])
    log_.error(cycle, "requests", "asks past message %llu, the last offered: %s",
               static_cast<unsigned long long>(offered_[channel]), what.c_str());
  if (on_request) on_request(seen_now);

  if (policy.silent || rng_.percent(policy.lose_request) || rng_.percent(policy.lose_answer) || !send) return;

  // the answer, perhaps cut short, in packets that each fit one frame
  uint64_t first = request.first;
  uint64_t end = std::min<uint64_t>(request.first + request.count, offered_[channel]);
  if (end > first && rng_.percent(policy.partial)) end = first + rng_.below(end - first);
  uint64_t due = (cycle + policy.latency) * kWireUnit;
  int line = policy.line >= 0 ? policy.line : static_cast<int>(rng_.below(2));
  while (first < end) {
    int limit = policy.split > 0 ? policy.split : 0xfffe;
    limit = static_cast<int>(std::min<uint64_t>(static_cast<uint64_t>(limit), end - first));
    PacketPlan plan;
    plan.channel = channel;
    plan.retx = true;
    plan.seq = first;
    plan.count = streams_.fit(channel, first, limit, max_payload(plan.ihl));
    plan.session = track.session;
    send(line, plan, due);
    answered_messages += plan.count;
    first += plan.count;
  }
}

}  // namespace feedtb
