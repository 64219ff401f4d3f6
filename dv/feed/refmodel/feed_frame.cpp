#include "feed_frame.h"

#include <algorithm>
#include <cstdio>

namespace feed_ref {

namespace {

constexpr uint16_t kEtherIpv4 = 0x0800;
constexpr uint16_t kEtherVlan = 0x8100;
constexpr uint16_t kEtherIpv6 = 0x86dd;
constexpr uint8_t kProtoUdp = 17;
constexpr uint8_t kProtoTcp = 6;
constexpr unsigned kEthBytes = 14;
constexpr unsigned kTagBytes = 4;
constexpr unsigned kUdpBytes = 8;
constexpr unsigned kMoldBytes = 20;
constexpr uint16_t kFlagMore = 0x2000;
constexpr uint16_t kOffsetMask = 0x1fff;
constexpr uint16_t kFlagDontFragment = 0x4000;
constexpr uint16_t kFaultOffset = 185;

void put16(Bytes& out, uint16_t value) {
  out.push_back(static_cast<uint8_t>(value >> 8));
  out.push_back(static_cast<uint8_t>(value));
}

void put32(Bytes& out, uint32_t value) {
  for (int shift = 24; shift >= 0; shift -= 8) out.push_back(static_cast<uint8_t>(value >> shift));
}

void put64(Bytes& out, uint64_t value) {
  for (int shift = 56; shift >= 0; shift -= 8) out.push_back(static_cast<uint8_t>(value >> shift));
}

void set16(uint8_t* at, uint16_t value) {
  at[0] = static_cast<uint8_t>(value >> 8);
  at[1] = static_cast<uint8_t>(value);
}

uint16_t get16(const uint8_t* at) { return static_cast<uint16_t>((at[0] << 8) | at[1]); }

uint32_t get32(const uint8_t* at) {
  return (uint32_t{at[0]} << 24) | (uint32_t{at[1]} << 16) | (uint32_t{at[2]} << 8) | at[3];
}

uint64_t get64(const uint8_t* at) { return (uint64_t{get32(at)} << 32) | get32(at + 4); }

void put_le(uint8_t* at, uint64_t value, unsigned bytes) {
  for (unsigned i = 0; i < bytes; i++) at[i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t get_le(const uint8_t* at, unsigned bytes) {
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; i++) value |= uint64_t{at[i]} << (8 * i);
  return value;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string mac_text(const Mac& mac) {
  char text[24];
  std::snprintf(text, sizeof text, "%02x:%02x:%02x:%02x:%02x:%02x", mac[0], mac[1], mac[2], mac[3], mac[4],
                mac[5]);
  return text;
}

}  // namespace

const char* counter_name(LineCounter counter) {
  static const char* const names[] = {"FRAMES",     "RECORD",     "CONTROL",     "DUPLICATE",   "ERR_TUSER",
                                      "ERR_LENGTH", "ERR_IPV4",   "ERR_PROTO",   "ERR_FRAG",    "ERR_CHANNEL",
                                      "ERR_SESSION", "OVF_CELLS", "OVF_HOLD",    "DRAIN",       "RESYNC",
                                      "RETX"};
  unsigned index = static_cast<unsigned>(counter);
  return index < kLineCounters ? names[index] : "?";
}

const char* counter_name(GlobalCounter counter) {
  static const char* const names[] = {"REC_DATA", "REC_GAP",      "REC_END",   "MSG_LOST",
                                      "REQUESTS", "RETX_TIMEOUT", "REC_STALL", "SEQ_STALL"};
  unsigned index = static_cast<unsigned>(counter);
  return index < kGlobalCounters ? names[index] : "?";
}

uint64_t mac_value(const Mac& mac) {
  uint64_t value = 0;
  for (uint8_t byte : mac) value = (value << 8) | byte;
  return value;
}

Mac mac_bytes(uint64_t value) {
  Mac mac{};
  for (unsigned i = 0; i < 6; i++) mac[i] = static_cast<uint8_t>(value >> (8 * (5 - i)));
  return mac;
}

Session session_bytes(const std::string& text) {
  Session session;
  session.fill(' ');
  for (size_t i = 0; i < session.size() && i < text.size(); i++) session[i] = static_cast<uint8_t>(text[i]);
  return session;
}

std::string session_text(const Session& session) {
  std::string text;
  for (uint8_t byte : session) {
    if (byte >= 0x20 && byte < 0x7f) {
      text += static_cast<char>(byte);
    } else {
      char escaped[8];
      std::snprintf(escaped, sizeof escaped, "\\x%02x", byte);
      text += escaped;
    }
  }
  return text;
}

std::string ip_text(uint32_t ip) {
  char text[20];
  std::snprintf(text, sizeof text, "%u.%u.%u.%u", ip >> 24, (ip >> 16) & 255, (ip >> 8) & 255, ip & 255);
  return text;
}

Mac multicast_mac(uint32_t group_ip) {
  return Mac{0x01, 0x00, 0x5e, static_cast<uint8_t>((group_ip >> 16) & 0x7f), static_cast<uint8_t>(group_ip >> 8),
             static_cast<uint8_t>(group_ip)};
}

uint16_t ones_sum(const uint8_t* bytes, size_t length) {
  uint32_t sum = 0;
  for (size_t i = 0; i < length; i += 2) {
    uint32_t word = uint32_t{bytes[i]} << 8;
    if (i + 1 < length) word |= bytes[i + 1];
    sum += word;
    sum = (sum & 0xffff) + (sum >> 16);
  }
  return static_cast<uint16_t>(sum);
}

uint16_t ipv4_checksum(const uint8_t* header, size_t length, size_t checksum_offset) {
  uint32_t sum = 0;
  for (size_t i = 0; i + 1 < length; i += 2) {
    if (i == checksum_offset) continue;
    sum += (uint32_t{header[i]} << 8) | header[i + 1];
    sum = (sum & 0xffff) + (sum >> 16);
  }
  return static_cast<uint16_t>(~sum);
}

Bytes message_blocks(const std::vector<Bytes>& messages) {
  Bytes out;
  for (const Bytes& message : messages) {
    put16(out, static_cast<uint16_t>(message.size()));
    out.insert(out.end(), message.begin(), message.end());
  }
  return out;
}

bool split_blocks(const Bytes& payload, unsigned count, std::vector<Bytes>& messages) {
  messages.clear();
  size_t at = 0;
  for (unsigned i = 0; i < count; i++) {
    if (at + 2 > payload.size()) return false;
    size_t length = get16(&payload[at]);
    at += 2;
    if (at + length > payload.size()) return false;
    messages.emplace_back(payload.begin() + static_cast<std::ptrdiff_t>(at),
                          payload.begin() + static_cast<std::ptrdiff_t>(at + length));
    at += length;
  }
  return at == payload.size();
}

Bytes message_for(unsigned channel, uint64_t seq, size_t length) {
  Bytes out(length);
  uint64_t state = (seq * 0x9e3779b97f4a7c15ULL) ^ (uint64_t{channel} << 56) ^ 0x5851f42d4c957f2dULL;
  for (size_t i = 0; i < length; i++) {
    state ^= state >> 29;
    state *= 0xbf58476d1ce4e5b9ULL;
    state ^= state >> 32;
    out[i] = static_cast<uint8_t>(state);
  }
  return out;
}

const char* fault_name(Fault fault) {
  static const char* const names[] = {"none",        "tuser",         "not_ipv4",        "not_udp",
                                      "two_tags",    "bad_version",   "short_ihl",       "bad_checksum",
                                      "more_fragments", "fragment_offset", "too_long",    "too_short",
                                      "udp_length",  "truncated",     "wrong_session",   "no_channel"};
  unsigned index = static_cast<unsigned>(fault);
  return index < static_cast<unsigned>(Fault::count) ? names[index] : "?";
}

LineCounter fault_counter(Fault fault) {
  switch (fault) {
    case Fault::none: return LineCounter::record;
    case Fault::tuser: return LineCounter::err_tuser;
    case Fault::not_ipv4:
    case Fault::not_udp:
    case Fault::two_tags: return LineCounter::err_proto;
    case Fault::bad_version:
    case Fault::short_ihl:
    case Fault::bad_checksum: return LineCounter::err_ipv4;
    case Fault::more_fragments:
    case Fault::fragment_offset: return LineCounter::err_frag;
    case Fault::too_long:
    case Fault::too_short:
    case Fault::udp_length:
    case Fault::truncated: return LineCounter::err_length;
    case Fault::wrong_session: return LineCounter::err_session;
    case Fault::no_channel: return LineCounter::err_channel;
    case Fault::count: break;
  }
  return LineCounter::count;
}

Endpoints feed_endpoints(uint32_t group_ip, uint16_t group_port, uint32_t source_ip, uint16_t source_port) {
  Endpoints to;
  to.dst_mac = multicast_mac(group_ip);
  to.src_mac = Mac{0x02, 0x00, 0x5e, 0x10, 0x00, 0x01};
  to.src_ip = source_ip;
  to.dst_ip = group_ip;
  to.src_port = source_port;
  to.dst_port = group_port;
  return to;
}

Endpoints retx_endpoints(uint32_t server_ip, uint16_t server_port, uint32_t own_ip, uint16_t own_port,
                         const Mac& own_mac) {
  Endpoints to;
  to.dst_mac = own_mac;
  to.src_mac = Mac{0x02, 0x00, 0x5e, 0x20, 0x00, 0x01};
  to.src_ip = server_ip;
  to.dst_ip = own_ip;
  to.src_port = server_port;
  to.dst_port = own_port;
  return to;
}

FrameSpec data_spec(const Endpoints& to, const Session& session, uint64_t seq, const std::vector<Bytes>& messages) {
  FrameSpec spec;
  spec.to = to;
  spec.session = session;
  spec.seq = seq;
  spec.count = static_cast<uint16_t>(messages.size());
  spec.payload = message_blocks(messages);
  return spec;
}

FrameSpec heartbeat_spec(const Endpoints& to, const Session& session, uint64_t next) {
  FrameSpec spec;
  spec.to = to;
  spec.session = session;
  spec.seq = next;
  spec.count = kCountHeartbeat;
  return spec;
}

FrameSpec end_spec(const Endpoints& to, const Session& session, uint64_t end) {
  FrameSpec spec = heartbeat_spec(to, session, end);
  spec.count = kCountEnd;
  return spec;
}

Frame build_frame(const FrameSpec& spec) {
  const Fault fault = spec.fault;
  Bytes payload = spec.payload;
  const unsigned ihl = std::min<unsigned>(std::max<unsigned>(spec.ihl, 5), 15);
  const unsigned ip_bytes = 4 * ihl;

  // ethernet
  Bytes out;
  out.insert(out.end(), spec.to.dst_mac.begin(), spec.to.dst_mac.end());
  out.insert(out.end(), spec.to.src_mac.begin(), spec.to.src_mac.end());
  if (fault == Fault::two_tags) {
    put16(out, kEtherVlan);
    put16(out, spec.vlan.value_or(1));
    put16(out, kEtherVlan);
    put16(out, 2);
  } else if (spec.vlan) {
    put16(out, kEtherVlan);
    put16(out, *spec.vlan);
  }
  put16(out, fault == Fault::not_ipv4 ? kEtherIpv6 : kEtherIpv4);
  const size_t h = out.size();

  // lengths, with filler where the fault needs a longer packet
  size_t total = ip_bytes + kUdpBytes + kMoldBytes + payload.size();
  if (fault == Fault::too_long && total <= kMaxTotalLength) {
    payload.resize(payload.size() + kMaxTotalLength + 1 - total, 0xa5);
    total = kMaxTotalLength + 1;
  }
  if (fault == Fault::truncated && h + total < kMinFrameBytes + spec.cut_bytes) {
    size_t more = kMinFrameBytes + spec.cut_bytes - h - total;
    payload.resize(payload.size() + more, 0x5a);
    total += more;
  }
  const size_t total_field = fault == Fault::too_short ? ip_bytes + kUdpBytes + kMoldBytes - 1 : total;

  // ipv4
  const uint8_t version = fault == Fault::bad_version ? 6 : 4;
  const uint8_t ihl_field = fault == Fault::short_ihl ? 4 : static_cast<uint8_t>(ihl);
  out.push_back(static_cast<uint8_t>((version << 4) | ihl_field));
  out.push_back(0);
  put16(out, static_cast<uint16_t>(total_field));
  put16(out, spec.identification);
  uint16_t flags = kFlagDontFragment;
  if (fault == Fault::more_fragments) flags = kFlagMore;
  if (fault == Fault::fragment_offset) flags = kFaultOffset;
  put16(out, flags);
  out.push_back(spec.ttl);
  out.push_back(fault == Fault::not_udp ? kProtoTcp : kProtoUdp);
  put16(out, 0);
  put32(out, spec.to.src_ip);
  put32(out, spec.to.dst_ip);
  for (unsigned i = 20; i < ip_bytes; i++) out.push_back(static_cast<uint8_t>(i == 20 ? 0x94 : i));
  uint16_t checksum = ipv4_checksum(&out[h], ip_bytes);
  if (fault == Fault::bad_checksum) checksum ^= 0x0001;
  set16(&out[h + 10], checksum);

  // udp
  const uint16_t dst_port = fault == Fault::no_channel ? spec.to.dst_port ^ 0x8000 : spec.to.dst_port;
  uint16_t udp_length = static_cast<uint16_t>(total_field - ip_bytes);
  if (fault == Fault::udp_length) udp_length++;
  put16(out, spec.to.src_port);
  put16(out, dst_port);
  put16(out, udp_length);
  put16(out, 0);

  // moldudp64
  Session session = spec.session;
  if (fault == Fault::wrong_session) session[9] ^= 0xff;
  out.insert(out.end(), session.begin(), session.end());
  put64(out, spec.seq);
  put16(out, spec.count);
  out.insert(out.end(), payload.begin(), payload.end());

  // padding
  out.resize(out.size() + spec.padding, spec.pad_byte);
  if (out.size() < kMinFrameBytes) out.resize(kMinFrameBytes, spec.pad_byte);
  if (fault == Fault::truncated) out.resize(h + total - spec.cut_bytes);

  Frame frame;
  frame.bytes = std::move(out);
  frame.tuser = fault == Fault::tuser;
  return frame;
}

uint64_t keep_mask(unsigned bytes) {
  if (bytes >= kBeatBytes) return ~uint64_t{0};
  return (uint64_t{1} << bytes) - 1;
}

std::vector<Beat> to_beats(const Bytes& bytes, bool tuser) {
  std::vector<Beat> beats;
  for (size_t at = 0; at < bytes.size(); at += kBeatBytes) {
    Beat beat;
    size_t length = std::min<size_t>(kBeatBytes, bytes.size() - at);
    std::copy(bytes.begin() + static_cast<std::ptrdiff_t>(at),
              bytes.begin() + static_cast<std::ptrdiff_t>(at + length), beat.data.begin());
    beat.keep = keep_mask(static_cast<unsigned>(length));
    beats.push_back(beat);
  }
  if (beats.empty()) beats.emplace_back();
  beats.back().last = true;
  beats.back().user = tuser;
  return beats;
}

std::vector<Beat> to_beats(const Frame& frame) { return to_beats(frame.bytes, frame.tuser); }

Frame from_beats(const std::vector<Beat>& beats) {
  Frame frame;
  for (const Beat& beat : beats) {
    for (unsigned i = 0; i < kBeatBytes; i++)
      if ((beat.keep >> i) & 1) frame.bytes.push_back(beat.data[i]);
    if (beat.last) frame.tuser = beat.user;
  }
  return frame;
}

Parsed parse_frame(const Bytes& bytes, bool tuser) {
  Parsed parsed;
  const size_t n = bytes.size();
  auto drop = [&parsed](LineCounter outcome) {
    parsed.outcome = outcome;
    return parsed;
  };

  if (tuser) return drop(LineCounter::err_tuser);

  // bytes past the frame's end read as zero up to the end of the largest header
  Bytes view(bytes);
  const size_t headers = kEthBytes + kTagBytes + 60 + kUdpBytes + kMoldBytes;
  if (view.size() < headers) view.resize(headers, 0);

  // ethertype after at most one tag
  uint16_t ether = get16(&view[12]);
  size_t h = kEthBytes;
  if (ether == kEtherVlan) {
    ether = get16(&view[16]);
    h += kTagBytes;
  }
  parsed.h = static_cast<unsigned>(h);
  if (ether != kEtherIpv4) return drop(LineCounter::err_proto);
  const uint8_t* ip = &view[h];
  if (ip[9] != kProtoUdp) return drop(LineCounter::err_proto);

  // ipv4 header
  const unsigned version = ip[0] >> 4;
  const unsigned ihl = ip[0] & 15;
  parsed.ihl = ihl;
  if (version != 4 || ihl < 5) return drop(LineCounter::err_ipv4);
  const size_t ip_bytes = 4 * ihl;
  if (ones_sum(ip, ip_bytes) != 0xffff) return drop(LineCounter::err_ipv4);

  // fragments
  const uint16_t flags = get16(ip + 6);
  if ((flags & kFlagMore) || (flags & kOffsetMask)) return drop(LineCounter::err_frag);

  // lengths
  const size_t total = get16(ip + 2);
  parsed.total_length = static_cast<unsigned>(total);
  if (total > kMaxTotalLength || total < ip_bytes + kUdpBytes + kMoldBytes) return drop(LineCounter::err_length);
  if (n < h + total) return drop(LineCounter::err_length);
  const uint8_t* udp = ip + ip_bytes;
  if (get16(udp + 4) != total - ip_bytes) return drop(LineCounter::err_length);

  // fields for the channel match and the sequencer
  parsed.src_ip = get32(ip + 12);
  parsed.dst_ip = get32(ip + 16);
  parsed.src_port = get16(udp);
  parsed.dst_port = get16(udp + 2);
  const uint8_t* mold = udp + kUdpBytes;
  std::copy(mold, mold + 10, parsed.session.begin());
  parsed.seq = get64(mold + 10);
  parsed.count = get16(mold + 18);
  parsed.payload.assign(mold + kMoldBytes, ip + total);
  parsed.outcome = LineCounter::record;
  return parsed;
}

bool Request::operator==(const Request& other) const {
  return dst_mac == other.dst_mac && src_mac == other.src_mac && src_ip == other.src_ip && dst_ip == other.dst_ip &&
         src_port == other.src_port && dst_port == other.dst_port && session == other.session &&
         first == other.first && count == other.count;
}

Beat build_request(const Request& request) {
  Bytes out;
  out.insert(out.end(), request.dst_mac.begin(), request.dst_mac.end());
  out.insert(out.end(), request.src_mac.begin(), request.src_mac.end());
  put16(out, kEtherIpv4);
  put16(out, 0x4500);
  put16(out, 48);
  put16(out, 0);
  put16(out, kFlagDontFragment);
  out.push_back(64);
  out.push_back(kProtoUdp);
  put16(out, 0);
  put32(out, request.src_ip);
  put32(out, request.dst_ip);
  set16(&out[24], ipv4_checksum(&out[14], 20));
  put16(out, request.src_port);
  put16(out, request.dst_port);
  put16(out, 28);
  put16(out, 0);
  out.insert(out.end(), request.session.begin(), request.session.end());
  put64(out, request.first);
  put16(out, request.count);

  Beat beat;
  std::copy(out.begin(), out.end(), beat.data.begin());
  beat.keep = keep_mask(kRequestBytes);
  beat.last = true;
  return beat;
}

std::vector<std::string> parse_request(const Beat& beat, Request& out) {
  std::vector<std::string> faults;
  const uint8_t* b = beat.data.data();
  auto expect16 = [&](unsigned at, uint16_t value, const char* field) {
    if (get16(b + at) != value)
      faults.push_back(std::string(field) + " is " + hex(get16(b + at)) + ", not " + hex(value));
  };

  std::copy(b, b + 6, out.dst_mac.begin());
  std::copy(b + 6, b + 12, out.src_mac.begin());
  out.src_ip = get32(b + 26);
  out.dst_ip = get32(b + 30);
  out.src_port = get16(b + 34);
  out.dst_port = get16(b + 36);
  std::copy(b + 42, b + 52, out.session.begin());
  out.first = get64(b + 52);
  out.count = get16(b + 60);

  if (beat.keep != keep_mask(kRequestBytes)) faults.push_back("tkeep is " + hex(beat.keep));
  if (!beat.last) faults.push_back("tlast low");
  expect16(12, kEtherIpv4, "EtherType");
  expect16(14, 0x4500, "version, IHL, DSCP");
  expect16(16, 48, "total length");
  expect16(18, 0, "identification");
  expect16(20, kFlagDontFragment, "flags");
  if (b[22] != 64) faults.push_back("TTL is " + std::to_string(b[22]));
  if (b[23] != kProtoUdp) faults.push_back("protocol is " + std::to_string(b[23]));
  expect16(24, ipv4_checksum(b + 14, 20), "header checksum");
  expect16(38, 28, "UDP length");
  expect16(40, 0, "UDP checksum");
  expect16(62, 0, "bytes 62 to 63");
  return faults;
}

std::string describe(const Request& request) {
  return "request " + session_text(request.session) + " first " + std::to_string(request.first) + " count " +
         std::to_string(request.count) + " to " + ip_text(request.dst_ip) + ":" + std::to_string(request.dst_port) +
         " from " + ip_text(request.src_ip) + ":" + std::to_string(request.src_port) + " " +
         mac_text(request.src_mac) + " > " + mac_text(request.dst_mac);
}

uint64_t Record::end() const {
  if (type == kRecordData) return seq + count;
  if (type == kRecordGap) return first_lost + lost_count;
  return seq;
}

bool Record::same_header(const Record& other) const {
  return type == other.type && channel == other.channel && source == other.source && count == other.count &&
         skip == other.skip && seq == other.seq && payload_bytes == other.payload_bytes &&
         first_lost == other.first_lost && lost_count == other.lost_count && session == other.session;
}

bool Record::operator==(const Record& other) const { return same_header(other) && payload == other.payload; }

std::vector<Beat> build_record(const Record& record) {
  std::vector<Beat> beats(1);
  uint8_t* b = beats[0].data.data();
  b[0] = record.type;
  b[1] = record.channel;
  b[2] = record.source;
  put_le(b + 4, record.count, 2);
  put_le(b + 6, record.skip, 2);
  put_le(b + 8, record.seq, 8);
  put_le(b + 16, record.payload_bytes, 2);
  put_le(b + 24, record.first_lost, 8);
  put_le(b + 32, record.lost_count, 8);
  std::copy(record.session.begin(), record.session.end(), b + 40);
  beats[0].keep = keep_mask(kBeatBytes);

  for (size_t at = 0; at < record.payload.size(); at += kBeatBytes) {
    Beat beat;
    size_t length = std::min<size_t>(kBeatBytes, record.payload.size() - at);
    std::copy(record.payload.begin() + static_cast<std::ptrdiff_t>(at),
              record.payload.begin() + static_cast<std::ptrdiff_t>(at + length), beat.data.begin());
    beat.keep = keep_mask(static_cast<unsigned>(length));
    beats.push_back(beat);
  }
  beats.back().last = true;
  return beats;
}

std::vector<std::string> parse_record(const std::vector<Beat>& beats, Record& out) {
  std::vector<std::string> faults;
  out = Record{};
  if (beats.empty()) {
    faults.push_back("no beat");
    return faults;
  }
  const uint8_t* b = beats[0].data.data();
  out.type = b[0];
  out.channel = b[1];
  out.source = b[2];
  out.count = static_cast<uint16_t>(get_le(b + 4, 2));
  out.skip = static_cast<uint16_t>(get_le(b + 6, 2));
  out.seq = get_le(b + 8, 8);
  out.payload_bytes = static_cast<uint16_t>(get_le(b + 16, 2));
  out.first_lost = get_le(b + 24, 8);
  out.lost_count = get_le(b + 32, 8);
  std::copy(b + 40, b + 50, out.session.begin());

  auto zero = [&](unsigned from, unsigned to, const char* field) {
    for (unsigned i = from; i < to; i++)
      if (b[i] != 0) {
        faults.push_back(std::string(field) + " byte " + std::to_string(i) + " is " + hex(b[i]));
        return;
      }
  };

  // header beat
  if (beats[0].keep != keep_mask(kBeatBytes)) faults.push_back("header tkeep is " + hex(beats[0].keep));
  if (out.type < kRecordData || out.type > kRecordEnd) faults.push_back("type " + std::to_string(out.type));
  if (out.channel >= kNumChannels) faults.push_back("channel " + std::to_string(out.channel));
  zero(3, 4, "reserved");
  zero(18, 24, "reserved");
  zero(50, 64, "reserved");
  if (out.type == kRecordData) {
    if (out.source > kSourceRetxB) faults.push_back("source " + std::to_string(out.source));
    if (out.count == kCountHeartbeat || out.count == kCountEnd) faults.push_back("data count " + std::to_string(out.count));
    if (out.count != kCountHeartbeat && out.skip >= out.count)
      faults.push_back("skip " + std::to_string(out.skip) + " not below count " + std::to_string(out.count));
    zero(24, 40, "first lost and lost count");
  } else {
    zero(2, 3, "source");
    zero(4, 8, "count and skip");
    zero(16, 18, "payload bytes");
  }
  if (out.type == kRecordGap) {
    if (out.first_lost != out.seq) faults.push_back("gap first lost differs from its sequence number");
    if (out.lost_count == 0) faults.push_back("gap of 0 messages");
  }
  if (out.type == kRecordEnd) zero(24, 40, "first lost and lost count");

  // payload beats
  const size_t payload_beats = (out.payload_bytes + kBeatBytes - 1) / kBeatBytes;
  if (beats.size() != 1 + payload_beats)
    faults.push_back(std::to_string(beats.size()) + " beats for " + std::to_string(out.payload_bytes) +
                     " payload bytes");
  for (size_t i = 0; i < beats.size(); i++) {
    bool last = i + 1 == beats.size();
    if (beats[i].last != last) faults.push_back("tlast " + std::string(beats[i].last ? "high" : "low") +
                                                " on beat " + std::to_string(i));
    if (i == 0) continue;
    size_t at = (i - 1) * kBeatBytes;
    unsigned length = at < out.payload_bytes ? static_cast<unsigned>(std::min<size_t>(kBeatBytes, out.payload_bytes - at)) : 0;
    if (beats[i].keep != keep_mask(length)) faults.push_back("tkeep " + hex(beats[i].keep) + " on beat " + std::to_string(i));
    for (unsigned j = 0; j < length; j++) out.payload.push_back(beats[i].data[j]);
  }
  return faults;
}

std::string describe(const Record& record) {
  static const char* const types[] = {"?", "data", "gap", "end"};
  std::string text = std::string(types[record.type <= kRecordEnd ? record.type : 0]) + " ch " +
                     std::to_string(record.channel);
  if (record.type == kRecordData) {
    text += " src " + std::to_string(record.source) + " S " + std::to_string(record.seq) + " count " +
            std::to_string(record.count) + " skip " + std::to_string(record.skip) + " P " +
            std::to_string(record.payload_bytes);
  } else if (record.type == kRecordGap) {
    text += " [" + std::to_string(record.first_lost) + ", " + std::to_string(record.first_lost + record.lost_count) + ")";
  } else {
    text += " at " + std::to_string(record.seq);
  }
  return text;
}

}  // namespace feed_ref
