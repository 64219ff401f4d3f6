#pragma once

#include <optional>

#include "feed_frame.h"
#include "tb_common.h"

namespace feedtb {

namespace fr = feed_ref;

struct MessageShape {
  int min_length = 20;
  int max_length = 60;
};

// the exchange's messages of every channel, rebuilt on demand from the sequence number
class Streams {
 public:
  std::array<MessageShape, kNumChannels> shapes;

  size_t length(int channel, uint64_t seq) const;
  Bytes blocks(int channel, uint64_t first, uint64_t end) const;
  // messages from first that fit a payload of max_payload bytes, at most limit
  uint16_t fit(int channel, uint64_t first, int limit, size_t max_payload) const;
};

// largest payload of a frame whose IPv4 header has ihl words
inline size_t max_payload(int ihl) { return 1500 - 4 * static_cast<size_t>(ihl) - 28; }

constexpr uint16_t kHeartbeat = 0;
constexpr uint16_t kEndOfSession = 0xffff;

struct PacketPlan {
  int channel = 0;
  bool retx = false;
  uint64_t seq = 0;
  uint16_t count = 1;
  fr::Fault fault = fr::Fault::none;
  std::optional<uint16_t> vlan;
  uint8_t ihl = 5;
  size_t padding = 0;
  std::optional<fr::Session> session;
  // bytes of noise instead of a frame, such as the frame that resynchronises a line
  size_t noise = 0;
  // frame cut to its first cut bytes, then zero bytes up to cut_fill
  size_t cut = 0;
  size_t cut_fill = 0;

  bool data() const { return noise == 0 && count != kHeartbeat && count != kEndOfSession; }
  uint64_t end() const { return data() ? seq + count : seq; }
};

// what the parser finds in a frame, from the frame library
struct FrameHeader {
  int outcome = kRecord;
  uint32_t src_ip = 0;
  uint32_t dst_ip = 0;
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  fr::Session session{};
  uint16_t count = 0;
};

struct SentFrame {
  PacketPlan plan;
  FrameHeader header;
  int line = 0;
  size_t bytes = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  bool started = false;
  bool done = false;
  bool counted = false;
  int64_t model_frame = -1;
};

}  // namespace feedtb
