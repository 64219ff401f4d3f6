#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

namespace feed_ref {

using Bytes = std::vector<uint8_t>;
using Mac = std::array<uint8_t, 6>;
using Session = std::array<uint8_t, 10>;

constexpr unsigned kBeatBytes = 64;
constexpr unsigned kNumChannels = 32;
constexpr unsigned kNumLines = 2;
constexpr uint16_t kCountHeartbeat = 0;
constexpr uint16_t kCountEnd = 0xFFFF;
constexpr unsigned kMinFrameBytes = 60;
constexpr unsigned kMaxTotalLength = 1500;
constexpr unsigned kRequestBytes = 62;

// line counters, k = 16 x line + index; indices 1 to 13 are the frame outcomes
enum class LineCounter : unsigned {
  frames = 0,
  record,
  control,
  duplicate,
  err_tuser,
  err_length,
  err_ipv4,
  err_proto,
  err_frag,
  err_channel,
  err_session,
  ovf_cells,
  ovf_hold,
  drain,
  resync,
  retx,
  count
};

enum class GlobalCounter : unsigned {
  rec_data = 0,
  rec_gap,
  rec_end,
  msg_lost,
  requests,
  retx_timeout,
  rec_stall,
  seq_stall,
  count
};

constexpr unsigned kLineCounters = static_cast<unsigned>(LineCounter::count);
constexpr unsigned kGlobalCounters = static_cast<unsigned>(GlobalCounter::count);
constexpr unsigned kNumCounters = kNumLines * kLineCounters + kGlobalCounters;

const char* counter_name(LineCounter counter);
const char* counter_name(GlobalCounter counter);

constexpr unsigned counter_index(unsigned line, LineCounter counter) {
  return line * kLineCounters + static_cast<unsigned>(counter);
}
constexpr unsigned counter_index(GlobalCounter counter) {
  return kNumLines * kLineCounters + static_cast<unsigned>(counter);
}

// byte-order helpers: registers hold the first byte of the frame in the most significant bits
uint64_t mac_value(const Mac& mac);
Mac mac_bytes(uint64_t value);
Session session_bytes(const std::string& text);  // first 10 characters, space padded
std::string session_text(const Session& session);
std::string ip_text(uint32_t ip);

// multicast destination MAC of an IPv4 group (01:00:5e and the low 23 bits)
Mac multicast_mac(uint32_t group_ip);

// ones' complement sum, folded to 16 bits, of big-endian 16-bit words (odd tail padded with 0)
uint16_t ones_sum(const uint8_t* bytes, size_t length);
// value for the IPv4 header checksum field, computed with the field taken as 0
uint16_t ipv4_checksum(const uint8_t* header, size_t length, size_t checksum_offset = 10);

// message blocks: each a 2-byte big-endian length and its bytes
Bytes message_blocks(const std::vector<Bytes>& messages);
// walk count blocks of a payload; false when they do not fill it exactly
bool split_blocks(const Bytes& payload, unsigned count, std::vector<Bytes>& messages);
// deterministic message contents, so a checker can rebuild what was sent
Bytes message_for(unsigned channel, uint64_t seq, size_t length);

// error classes of the frame outcomes table, one fault per frame
enum class Fault {
  none,
  tuser,            // ERR_TUSER
  not_ipv4,         // ERR_PROTO: EtherType 0x86dd
  not_udp,          // ERR_PROTO: protocol 6
  two_tags,         // ERR_PROTO: a second 802.1Q tag ahead of 0x0800
  bad_version,      // ERR_IPV4: version 6
  short_ihl,        // ERR_IPV4: IHL field 4 over a 20-byte header
  bad_checksum,     // ERR_IPV4
  more_fragments,   // ERR_FRAG: MF set
  fragment_offset,  // ERR_FRAG: offset 185 (1480 bytes), MF clear
  too_long,         // ERR_LENGTH: filler bytes appended until T > 1500
  too_short,        // ERR_LENGTH: T = 4 x IHL + 27, UDP length agreeing
  udp_length,       // ERR_LENGTH: UDP length one above T - 4 x IHL
  truncated,        // ERR_LENGTH: frame cut to H + T - cut_bytes
  wrong_session,    // ERR_SESSION: byte 9 of the session inverted
  no_channel,       // ERR_CHANNEL: destination port bit 15 inverted
  count
};

const char* fault_name(Fault fault);
// the counter the frame outcomes table names for a fault (record for none)
LineCounter fault_counter(Fault fault);

// addressing of one downstream frame
struct Endpoints {
  Mac dst_mac{};
  Mac src_mac{};
  uint32_t src_ip = 0;
  uint32_t dst_ip = 0;
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
};

// feed packet to a group, or a retransmission answer from a server to the block
Endpoints feed_endpoints(uint32_t group_ip, uint16_t group_port, uint32_t source_ip = 0x0a000001,
                         uint16_t source_port = 30000);
Endpoints retx_endpoints(uint32_t server_ip, uint16_t server_port, uint32_t own_ip, uint16_t own_port,
                         const Mac& own_mac = Mac{});

// one downstream frame, built byte by byte
struct FrameSpec {
  Endpoints to;
  std::optional<uint16_t> vlan;  // TCI of one 802.1Q tag
  uint8_t ihl = 5;               // 5 to 15; option bytes are a pattern
  uint16_t identification = 0;
  uint8_t ttl = 64;
  Session session{};
  uint64_t seq = 0;
  uint16_t count = 0;  // 0 heartbeat, 0xffff end of session
  Bytes payload;       // message blocks as sent
  size_t padding = 0;  // bytes past H + T
  uint8_t pad_byte = 0;
  Fault fault = Fault::none;
  size_t cut_bytes = 1;  // for Fault::truncated
};

struct Frame {
  Bytes bytes;
  bool tuser = false;
};

// convenience specs; payload built from messages with message_blocks
FrameSpec data_spec(const Endpoints& to, const Session& session, uint64_t seq, const std::vector<Bytes>& messages);
FrameSpec heartbeat_spec(const Endpoints& to, const Session& session, uint64_t next);
FrameSpec end_spec(const Endpoints& to, const Session& session, uint64_t end);

Frame build_frame(const FrameSpec& spec);

// 64-byte beats as on i_rx*_t*; tuser only on the last beat
struct Beat {
  std::array<uint8_t, kBeatBytes> data{};
  uint64_t keep = 0;
  bool last = false;
  bool user = false;
};

uint64_t keep_mask(unsigned bytes);  // low bytes set, all ones for 64
std::vector<Beat> to_beats(const Frame& frame);
std::vector<Beat> to_beats(const Bytes& bytes, bool tuser = false);
Frame from_beats(const std::vector<Beat>& beats);

// what the parser reads of a downstream frame
struct Parsed {
  LineCounter outcome = LineCounter::record;  // err_* when dropped before channel match, else record
  unsigned h = 0;                             // IPv4 header offset
  unsigned ihl = 0;
  unsigned total_length = 0;  // T
  uint32_t src_ip = 0;
  uint32_t dst_ip = 0;
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  Session session{};
  uint64_t seq = 0;
  uint16_t count = 0;
  Bytes payload;  // P = T - 4 x IHL - 28 bytes
};

// checks of the frame outcomes table down to ERR_LENGTH, in the table's order
Parsed parse_frame(const Bytes& bytes, bool tuser = false);
inline Parsed parse_frame(const Frame& frame) { return parse_frame(frame.bytes, frame.tuser); }

// retransmission request
struct Request {
  Mac dst_mac{};  // GW_MAC
  Mac src_mac{};  // OWN_MAC
  uint32_t src_ip = 0;  // OWN_IP
  uint32_t dst_ip = 0;  // CH_SERVER_IP
  uint16_t src_port = 0;  // OWN_PORT
  uint16_t dst_port = 0;  // CH_SERVER_PORT
  Session session{};
  uint64_t first = 0;
  uint16_t count = 0;

  bool operator==(const Request& other) const;
  bool operator!=(const Request& other) const { return !(*this == other); }
};

Beat build_request(const Request& request);
// checks every byte of the request frame table, keep and last; returns the faults found,
// empty when well formed, and fills out from the variable fields either way
std::vector<std::string> parse_request(const Beat& beat, Request& out);
std::string describe(const Request& request);

// record header and payload
constexpr uint8_t kRecordData = 1;
constexpr uint8_t kRecordGap = 2;
constexpr uint8_t kRecordEnd = 3;
constexpr uint8_t kSourceLineA = 0;
constexpr uint8_t kSourceLineB = 1;
constexpr uint8_t kSourceRetxA = 2;
constexpr uint8_t kSourceRetxB = 3;

struct Record {
  uint8_t type = 0;
  uint8_t channel = 0;
  uint8_t source = 0;
  uint16_t count = 0;
  uint16_t skip = 0;
  uint64_t seq = 0;
  uint16_t payload_bytes = 0;
  uint64_t first_lost = 0;
  uint64_t lost_count = 0;
  Session session{};
  Bytes payload;

  // sequence number after the record: N for data, first lost + lost count for a gap
  uint64_t end() const;
  // every header field, payload aside
  bool same_header(const Record& other) const;
  bool operator==(const Record& other) const;
  bool operator!=(const Record& other) const { return !(*this == other); }
};

std::vector<Beat> build_record(const Record& record);
// checks keep, last, beat count and the reserved and zero fields of the record header table
std::vector<std::string> parse_record(const std::vector<Beat>& beats, Record& out);
std::string describe(const Record& record);

}  // namespace feed_ref
