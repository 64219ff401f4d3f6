#pragma once

#include "tb_common.h"

namespace feedtb {

using Session = std::array<uint8_t, 10>;

struct ChannelSettings {
  bool enable = false;
  bool learn = false;
  bool retx = false;
  uint32_t group_ip = 0;
  uint16_t group_port = 0;
  uint32_t server_ip = 0;
  uint16_t server_port = 0;
  uint16_t hold_limit = 2047;
  Session session{};
  uint64_t start = 1;

  uint32_t ctrl() const { return (enable ? kChEnable : 0) | (learn ? kChLearn : 0) | (retx ? kChRetx : 0); }
};

// what the harness has written into the block
struct Settings {
  uint64_t own_mac = 0x02'00'5e'10'00'01ull;
  uint64_t gw_mac = 0x02'00'5e'20'00'fe;
  uint32_t own_ip = 0x0a010101;
  uint16_t own_port = 40000;
  uint16_t skew_window = 600;
  uint32_t retx_timeout = 5000;
  int retx_retries = 2;
  int retx_max_count = 64;
  uint32_t irq_enable = 0;
  std::array<ChannelSettings, kNumChannels> channels;

  int max_count() const { return retx_max_count == 0 ? 1 : retx_max_count; }
  // a gap opened at E ends within this many cycles while records are ready, each of its timer
  // expiries taking up to expiry_wait() cycles to be decided
  uint64_t gap_bound(bool retx = true) const {
    uint64_t repeats = retx ? static_cast<uint64_t>(retx_retries) + 1 : 0;
    return skew_window + repeats * retx_timeout + (repeats + 1) * expiry_wait();
  }
  static constexpr uint64_t expiry_wait() { return 48 * (3 * kNumChannels + 14) + kNumChannels; }
};

// group, server and session of every channel, distinct per channel and per seed
Settings default_settings(uint64_t seed);

uint32_t session_word(const Session& session, int word);

}  // namespace feedtb
