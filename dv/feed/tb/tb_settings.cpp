#include "tb_settings.h"

namespace feedtb {

Settings default_settings(uint64_t seed) {
  Settings settings;
  Rng rng(seed * 0x51ed27 + 11);
  for (int c = 0; c < kNumChannels; c++) {
    ChannelSettings& channel = settings.channels[c];
    channel.group_ip = 0xef010000u | static_cast<uint32_t>(c * 7 + 3);
    channel.group_port = static_cast<uint16_t>(20000 + 3 * c);
    channel.server_ip = 0x0a0a0000u | static_cast<uint32_t>(c % 4 + 1);
    channel.server_port = static_cast<uint16_t>(30000 + c);
    for (auto& byte : channel.session) byte = static_cast<uint8_t>('0' + rng.below(43));
    channel.start = 1 + rng.below(1000000);
  }
  return settings;
}

uint32_t session_word(const Session& session, int word) {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) {
    int index = 4 * word + i;
    value = value << 8 | (index < 10 ? session[index] : 0);
  }
  return value;
}

}  // namespace feedtb
