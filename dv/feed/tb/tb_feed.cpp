#include "tb_feed.h"

namespace feedtb {

size_t Streams::length(int channel, uint64_t seq) const {
  const MessageShape& shape = shapes[channel];
  uint64_t state = seq * 0xd1b54a32d192ed03ull + static_cast<uint64_t>(channel) * 0x9e3779b97f4a7c15ull;
  state ^= state >> 31;
  state *= 0x94d049bb133111ebull;
  state ^= state >> 29;
  uint64_t span = static_cast<uint64_t>(shape.max_length - shape.min_length + 1);
  return static_cast<size_t>(shape.min_length) + static_cast<size_t>(state % span);
}

Bytes Streams::blocks(int channel, uint64_t first, uint64_t end) const {
  std::vector<Bytes> messages;
  for (uint64_t seq = first; seq < end; seq++)
    messages.push_back(fr::message_for(static_cast<unsigned>(channel), seq, length(channel, seq)));
  return fr::message_blocks(messages);
}

uint16_t Streams::fit(int channel, uint64_t first, int limit, size_t max_payload) const {
  size_t bytes = 0;
  int count = 0;
  while (count < limit) {
    size_t next = bytes + 2 + length(channel, first + static_cast<uint64_t>(count));
    if (next > max_payload) break;
    bytes = next;
    count++;
  }
  return static_cast<uint16_t>(count);
}

}  // namespace feedtb
