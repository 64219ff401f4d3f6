#include <algorithm>
#include <array>
#include <map>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "feed_frame.h"
#include "feed_ref.h"

using namespace feed_ref;

namespace {

int passed = 0;
int failed = 0;

void expect(const std::string& name, bool condition, const std::string& why = "") {
  if (condition) {
    passed++;
    std::printf("PASS %s\n", name.c_str());
    return;
  }
  failed++;
  std::printf("FAIL %s: %s\n", name.c_str(), why.empty() ? "expectation not met" : why.c_str());
}

void frame_tests() {
  const Session session = session_bytes("SESSION001");
  const Endpoints group = feed_endpoints(0xef010101, 5001, 0x0a000001, 30000);

  // checksum of the usual textbook header, 0xb861
  {
    const uint8_t header[20] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                                0xb8, 0x61, 0xc0, 0xa8, 0x00, 0x01, 0xc0, 0xa8, 0x00, 0xc7};
    expect("checksum_textbook", ipv4_checksum(header, 20) == 0xb861 && ones_sum(header, 20) == 0xffff);
  }

  // heartbeat to 239.1.1.1 from 10.0.0.1, T = 48: sum 0xbf45, checksum 0x40ba
  {
    Frame frame = build_frame(heartbeat_spec(group, session, 77));
    const Bytes& b = frame.bytes;
    bool ok = b.size() == 62 && b[12] == 0x08 && b[13] == 0x00 && b[14] == 0x45 && b[16] == 0x00 && b[17] == 48;
    ok = ok && b[24] == 0x40 && b[25] == 0xba && b[23] == 17 && b[20] == 0x40 && b[21] == 0x00;
    ok = ok && b[36] == 0x13 && b[37] == 0x89 && b[38] == 0 && b[39] == 28;
    ok = ok && b[42] == 'S' && b[51] == '1' && b[59] == 77 && b[60] == 0 && b[61] == 0;
    expect("heartbeat_bytes", ok);
  }

  // one tag, IHL 7, two messages: H = 18, U = 46, M = 54, T = 28 + 8 + 20 + 11
  {
    FrameSpec spec = data_spec(group, session, 0x0102030405060708ULL, {Bytes{1, 2, 3}, Bytes{4, 5, 6, 7}});
    spec.vlan = 0x0123;
    spec.ihl = 7;
    Frame frame = build_frame(spec);
    const Bytes& b = frame.bytes;
    bool ok = b.size() == 18 + 67 && b[12] == 0x81 && b[13] == 0x00 && b[14] == 0x01 && b[15] == 0x23;
    ok = ok && b[16] == 0x08 && b[17] == 0x00 && b[18] == 0x47 && b[20] == 0 && b[21] == 67;
    ok = ok && ones_sum(&b[18], 28) == 0xffff && b[46] == 0x75 && b[47] == 0x30 && b[50] == 0 && b[51] == 39;
    ok = ok && b[64] == 0x01 && b[71] == 0x08 && b[72] == 0 && b[73] == 2;
    ok = ok && b[74] == 0 && b[75] == 3 && b[76] == 1 && b[79] == 0 && b[80] == 4 && b[84] == 7;
    expect("tagged_options_bytes", ok);
  }

  // round trips through beats and the parser, every IHL, with and without a tag and padding
  {
    bool ok = true;
    for (unsigned ihl = 5; ihl <= 15; ihl++) {
      for (int tagged = 0; tagged < 2; tagged++) {
        std::vector<Bytes> messages;
        for (unsigned i = 0; i < ihl; i++) messages.push_back(message_for(3, 1000 + i, 20 + 7 * i));
        FrameSpec spec = data_spec(group, session, 1000, messages);
        spec.ihl = static_cast<uint8_t>(ihl);
        if (tagged) spec.vlan = 7;
        spec.padding = ihl;
        spec.pad_byte = 0xee;
        Frame frame = build_frame(spec);
        std::vector<Beat> beats = to_beats(frame);
        size_t expected_beats = (frame.bytes.size() + 63) / 64;
        ok = ok && beats.size() == expected_beats && beats.back().last && !beats.front().user;
        for (size_t i = 0; i + 1 < beats.size(); i++) ok = ok && beats[i].keep == ~uint64_t{0} && !beats[i].last;
        ok = ok && beats.back().keep == keep_mask(static_cast<unsigned>(frame.bytes.size() - 64 * (expected_beats - 1)));
        Frame again = from_beats(beats);
        ok = ok && again.bytes == frame.bytes && !again.tuser;
        Parsed parsed = parse_frame(again);
        std::vector<Bytes> walked;
        ok = ok && parsed.outcome == LineCounter::record && parsed.h == (tagged ? 18u : 14u) && parsed.ihl == ihl;
        ok = ok && parsed.dst_ip == 0xef010101 && parsed.dst_port == 5001 && parsed.src_ip == 0x0a000001;
        ok = ok && parsed.session == session && parsed.seq == 1000 && parsed.count == ihl;
        ok = ok && parsed.payload == spec.payload && split_blocks(parsed.payload, parsed.count, walked);
        ok = ok && walked == messages;
      }
    }
    expect("frame_round_trip", ok);
  }

  // end of session and retransmission answer
  {
    Frame end = build_frame(end_spec(group, session, 5000));
    Parsed parsed = parse_frame(end);
    bool ok = parsed.outcome == LineCounter::record && parsed.count == 0xffff && parsed.seq == 5000 &&
              parsed.payload.empty();
    Endpoints answer = retx_endpoints(0x0a0a0a0a, 7000, 0x0a000002, 6000, mac_bytes(0x020000000002ULL));
    Frame retx = build_frame(data_spec(answer, session, 42, {Bytes(30, 9)}));
    Parsed back = parse_frame(retx);
    ok = ok && back.src_ip == 0x0a0a0a0a && back.src_port == 7000 && back.dst_ip == 0x0a000002 &&
         back.dst_port == 6000 && retx.bytes[5] == 0x02 && back.payload.size() == 32;
    expect("end_and_retx_frames", ok);
  }

  // frame beats: 130 bytes is two full beats and 2 bytes
  {
    Bytes bytes(130);
    for (size_t i = 0; i < bytes.size(); i++) bytes[i] = static_cast<uint8_t>(i);
    std::vector<Beat> beats = to_beats(bytes, true);
    expect("beat_split", beats.size() == 3 && beats[2].keep == 0x3 && beats[2].data[1] == 129 && beats[2].user &&
                             !beats[1].user && beats[1].data[0] == 64 && beats[2].last && !beats[1].last);
  }

  // parser outcome for each class decided before the channel match
  {
    struct Case {
      Fault fault;
      LineCounter outcome;
    };
    const Case cases[] = {
        {Fault::none, LineCounter::record},
        {Fault::tuser, LineCounter::err_tuser},
        {Fault::not_ipv4, LineCounter::err_proto},
        {Fault::not_udp, LineCounter::err_proto},
        {Fault::two_tags, LineCounter::err_proto},
        {Fault::bad_version, LineCounter::err_ipv4},
        {Fault::short_ihl, LineCounter::err_ipv4},
        {Fault::bad_checksum, LineCounter::err_ipv4},
        {Fault::more_fragments, LineCounter::err_frag},
        {Fault::fragment_offset, LineCounter::err_frag},
        {Fault::too_long, LineCounter::err_length},
        {Fault::too_short, LineCounter::err_length},
        {Fault::udp_length, LineCounter::err_length},
        {Fault::truncated, LineCounter::err_length},
        {Fault::wrong_session, LineCounter::record},
        {Fault::no_channel, LineCounter::record},
    };
    for (const Case& c : cases) {
      for (int tagged = 0; tagged < 2; tagged++) {
        FrameSpec spec = data_spec(group, session, 10, {Bytes(20, 1)});
        if (tagged) spec.vlan = 3;
        spec.ihl = 6;
        spec.fault = c.fault;
        Frame frame = build_frame(spec);
        Parsed parsed = parse_frame(frame);
        std::string name = std::string("parse_") + fault_name(c.fault) + (tagged ? "_tagged" : "");
        expect(name.c_str(), parsed.outcome == c.outcome && frame.bytes.size() >= kMinFrameBytes);
      }
    }
  }

  // a tuser frame is ERR_TUSER whatever else is wrong; a fragment with a bad checksum is ERR_IPV4
  {
    FrameSpec spec = data_spec(group, session, 10, {Bytes(20, 1)});
    spec.fault = Fault::not_udp;
    Frame frame = build_frame(spec);
    bool ok = parse_frame(frame.bytes, true).outcome == LineCounter::err_tuser;
    spec.fault = Fault::more_fragments;
    frame = build_frame(spec);
    frame.bytes[14 + 11] ^= 0x10;
    ok = ok && parse_frame(frame).outcome == LineCounter::err_ipv4;
    frame.bytes[14 + 9] = 6;
    ok = ok && parse_frame(frame).outcome == LineCounter::err_proto;
    expect("parse_priority", ok);
  }

  // bytes past a frame's end read as zero: cut before the protocol byte, inside the addresses, and
  // after the headers
  {
    FrameSpec spec = data_spec(group, session, 10, {Bytes(20, 1)});
    Frame frame = build_frame(spec);
    Bytes before_protocol(frame.bytes.begin(), frame.bytes.begin() + 14 + 9);
    Bytes in_addresses(frame.bytes.begin(), frame.bytes.begin() + 14 + 14);
    Bytes after_headers(frame.bytes.begin(), frame.bytes.begin() + 14 + 20 + 8 + 20 + 4);
    Bytes tag_only(frame.bytes.begin(), frame.bytes.begin() + 12);
    tag_only.push_back(0x81);
    tag_only.push_back(0x00);
    expect("parse_cut_zero_bytes", parse_frame(before_protocol).outcome == LineCounter::err_proto &&
                                       parse_frame(in_addresses).outcome == LineCounter::err_ipv4 &&
                                       parse_frame(after_headers).outcome == LineCounter::err_length &&
                                       parse_frame(tag_only).outcome == LineCounter::err_proto);
  }

  // request: OWN_IP 10.0.0.2, server 10.1.1.1, sum 0xda45 and checksum 0x25ba
  {
    Request request;
    request.dst_mac = mac_bytes(0x0a0b0c0d0e0fULL);
    request.src_mac = mac_bytes(0x020000000002ULL);
    request.src_ip = 0x0a000002;
    request.dst_ip = 0x0a010101;
    request.src_port = 6000;
    request.dst_port = 7000;
    request.session = session;
    request.first = 0x1122334455667788ULL;
    request.count = 0x0203;
    Beat beat = build_request(request);
    const uint8_t* b = beat.data.data();
    bool ok = beat.keep == 0x3fffffffffffffffULL && beat.last && b[0] == 0x0a && b[5] == 0x0f && b[11] == 0x02;
    ok = ok && b[14] == 0x45 && b[17] == 48 && b[20] == 0x40 && b[22] == 64 && b[23] == 17;
    ok = ok && b[24] == 0x25 && b[25] == 0xba && b[29] == 0x02 && b[30] == 0x0a && b[33] == 0x01;
    ok = ok && b[34] == 0x17 && b[35] == 0x70 && b[36] == 0x1b && b[37] == 0x58 && b[39] == 28 && b[41] == 0;
    ok = ok && b[42] == 'S' && b[52] == 0x11 && b[59] == 0x88 && b[60] == 0x02 && b[61] == 0x03 && b[62] == 0;
    Request back;
    ok = ok && parse_request(beat, back).empty() && back == request;
    expect("request_bytes", ok);

    // every fixed byte is checked; the variable ones are returned
    bool all = true;
    for (unsigned i = 0; i < 64; i++) {
      Beat bad = beat;
      bad.data[i] ^= 0x01;
      Request seen;
      std::vector<std::string> faults = parse_request(bad, seen);
      bool variable = i < 12 || (i >= 34 && i < 38) || (i >= 42 && i < 62);
      if (variable) {
        all = all && faults.empty() && seen != request;
      } else {
        all = all && !faults.empty();
      }
    }
    Beat short_keep = beat;
    short_keep.keep >>= 1;
    Request seen;
    all = all && !parse_request(short_keep, seen).empty();
    Beat no_last = beat;
    no_last.last = false;
    all = all && !parse_request(no_last, seen).empty();
    expect("request_every_byte", all);
  }

  // records: header fields in their byte places and payload beats
  {
    Record record;
    record.type = kRecordData;
    record.channel = 5;
    record.source = kSourceRetxB;
    record.count = 3;
    record.skip = 1;
    record.seq = 0x0102030405060708ULL;
    record.payload = Bytes(130, 0x33);
    record.payload_bytes = 130;
    record.session = session;
    std::vector<Beat> beats = build_record(record);
    const uint8_t* b = beats[0].data.data();
    bool ok = beats.size() == 4 && b[0] == 1 && b[1] == 5 && b[2] == 3 && b[4] == 3 && b[5] == 0 && b[6] == 1;
    ok = ok && b[8] == 0x08 && b[15] == 0x01 && b[16] == 130 && b[17] == 0 && b[40] == 'S' && b[49] == '1';
    ok = ok && beats[0].keep == ~uint64_t{0} && !beats[0].last && beats[3].keep == 0x3 && beats[3].last;
    Record back;
    ok = ok && parse_record(beats, back).empty() && back == record;

    Record gap;
    gap.type = kRecordGap;
    gap.channel = 31;
    gap.seq = 100;
    gap.first_lost = 100;
    gap.lost_count = 0x1ff;
    gap.session = session;
    std::vector<Beat> gap_beats = build_record(gap);
    const uint8_t* g = gap_beats[0].data.data();
    ok = ok && gap_beats.size() == 1 && gap_beats[0].last && g[0] == 2 && g[1] == 31 && g[8] == 100 && g[24] == 100;
    ok = ok && g[32] == 0xff && g[33] == 0x01 && parse_record(gap_beats, back).empty() && back == gap;

    // 128 payload bytes end on a full beat
    record.payload = Bytes(128, 1);
    record.payload_bytes = 128;
    beats = build_record(record);
    ok = ok && beats.size() == 3 && beats[2].keep == ~uint64_t{0} && parse_record(beats, back).empty();

    // a set reserved byte and a wrong tkeep are reported
    beats[0].data[20] = 1;
    ok = ok && !parse_record(beats, back).empty();
    beats = build_record(record);
    beats[2].keep >>= 1;
    ok = ok && !parse_record(beats, back).empty();
    beats = build_record(record);
    beats[1].last = true;
    ok = ok && !parse_record(beats, back).empty();
    expect("record_round_trip", ok);
  }
}

// model benches

struct Bench {
  Model model;
  StreamChecker checker;
  Session session = session_bytes("SESSION001");
  GlobalSettings global;
  std::array<size_t, kNumChannels> checked{};

  explicit Bench(const Model::Options& options = Model::Options{}) : model(options) {
    global.own_mac = mac_bytes(0x020000000002ULL);
    global.gw_mac = mac_bytes(0x0a0b0c0d0e0fULL);
    global.own_ip = 0x0a000002;
    global.own_port = 6000;
    global.skew_window = 50;
    global.retx_timeout = 1000;
    global.retx_retries = 2;
    global.retx_max_count = 1000;
    model.reset(0);
    model.set_global(global, 1);
    checker.set_contents(
        [](unsigned c, uint64_t seq, const Bytes& message) { return message == message_for(c, seq, 20); });
  }

  ChannelSettings settings(unsigned c) const {
    ChannelSettings s;
    s.enable = true;
    s.group_ip = 0xef000100 + c;
    s.group_port = static_cast<uint16_t>(5000 + c);
    s.server_ip = 0x0a640000 + c;
    s.server_port = static_cast<uint16_t>(7000 + c);
    s.hold_limit = 2047;
    s.session = session;
    s.start = 100;
    return s;
  }

  void open(unsigned c, const ChannelSettings& s, uint64_t at = 2) {
    model.set_channel(c, s, at);
    if (!s.learn) checker.start(c, s.start);
  }
  void open(unsigned c, uint64_t at = 2) { open(c, settings(c), at); }

  FrameSpec packet(unsigned c, uint64_t seq, unsigned count, bool retx = false) const {
    std::vector<Bytes> messages;
    for (unsigned i = 0; i < count; i++) messages.push_back(message_for(c, seq + i, 20));
    ChannelSettings s = settings(c);
    Endpoints to = retx ? retx_endpoints(s.server_ip, s.server_port, global.own_ip, global.own_port, global.own_mac)
                        : feed_endpoints(s.group_ip, s.group_port);
    return data_spec(to, session, seq, messages);
  }
  FrameSpec control(unsigned c, uint64_t seq, uint16_t count) const {
    FrameSpec spec = packet(c, seq, 0);
    spec.count = count;
    return spec;
  }

  int64_t send(unsigned line, unsigned c, uint64_t seq, unsigned count, uint64_t at) {
    return model.frame(line, packet(c, seq, count), at);
  }
  int64_t send_retx(unsigned line, unsigned c, uint64_t seq, unsigned count, uint64_t at) {
    return model.frame(line, packet(c, seq, count, true), at);
  }
  int64_t heartbeat(unsigned line, unsigned c, uint64_t next, uint64_t at) {
    return model.frame(line, control(c, next, kCountHeartbeat), at);
  }
  int64_t end(unsigned line, unsigned c, uint64_t seq, uint64_t at) {
    return model.frame(line, control(c, seq, kCountEnd), at);
  }

  // records of a channel as text, each also handed to the stream checker once
  std::vector<std::string> records(unsigned c) {
    std::vector<std::string> out;
    const std::vector<RecordOut>& all = model.records(c);
    for (size_t i = 0; i < all.size(); i++) {
      out.push_back(describe(all[i].record));
      if (i >= checked[c]) checker.record(all[i].record);
    }
    checked[c] = all.size();
    return out;
  }

  uint64_t count(unsigned line, LineCounter c) const { return model.counter(line, c); }
  uint64_t count(GlobalCounter c) const { return model.counter(c); }

  // every frame ended in one outcome
  bool accounted() const {
    for (unsigned line = 0; line < kNumLines; line++) {
      uint64_t sum = 0;
      for (unsigned i = 1; i <= static_cast<unsigned>(LineCounter::drain); i++)
        sum += model.counter(line, static_cast<LineCounter>(i));
      if (sum != model.counter(line, LineCounter::frames)) return false;
    }
    return true;
  }
};

std::string data_text(unsigned c, unsigned source, uint64_t s, unsigned count, unsigned skip) {
  return "data ch " + std::to_string(c) + " src " + std::to_string(source) + " S " + std::to_string(s) + " count " +
         std::to_string(count) + " skip " + std::to_string(skip) + " P " + std::to_string(22 * count);
}

std::string gap_text(unsigned c, uint64_t first, uint64_t end) {
  return "gap ch " + std::to_string(c) + " [" + std::to_string(first) + ", " + std::to_string(end) + ")";
}

std::string end_text(unsigned c, uint64_t seq) { return "end ch " + std::to_string(c) + " at " + std::to_string(seq); }

std::string join(const std::vector<std::string>& lines) {
  std::string text;
  for (const std::string& line : lines) text += (text.empty() ? "" : " | ") + line;
  return text;
}

// records equal, checker clean, every frame accounted for
void expect_records(const std::string& name, Bench& bench, unsigned c, const std::vector<std::string>& expected,
                    const std::string& extra_why = "", bool extra = true) {
  std::vector<std::string> got = bench.records(c);
  std::string why;
  if (got != expected) why = "records " + join(got) + ", expected " + join(expected);
  if (!bench.checker.ok()) why += (why.empty() ? "" : "; ") + bench.checker.errors().front();
  if (!bench.accounted()) why += (why.empty() ? "" : "; ") + std::string("FRAMES differs from the sum of outcomes");
  if (!extra) why += (why.empty() ? "" : "; ") + extra_why;
  expect(name, why.empty(), why);
}

std::string counters_text(const Bench& bench) {
  std::string text;
  for (unsigned k = 0; k < kNumCounters; k++) {
    uint64_t value = bench.model.counter(k);
    if (value == 0) continue;
    std::string name = k < kNumLines * kLineCounters
                           ? std::string(k < kLineCounters ? "A." : "B.") +
                                 counter_name(static_cast<LineCounter>(k % kLineCounters))
                           : counter_name(static_cast<GlobalCounter>(k - kNumLines * kLineCounters));
    text += (text.empty() ? "" : " ") + name + "=" + std::to_string(value);
  }
  return text;
}

// expected counters, every other counter 0
bool counters_are(const Bench& bench, const std::vector<std::pair<std::string, uint64_t>>& expected,
                  std::string& why) {
  std::string want;
  for (const auto& item : expected) want += (want.empty() ? "" : " ") + item.first + "=" + std::to_string(item.second);
  std::string got = counters_text(bench);
  if (got == want) return true;
  why = "counters " + got + ", expected " + want;
  return false;
}

void expect_counters(const std::string& name, const Bench& bench,
                     const std::vector<std::pair<std::string, uint64_t>>& expected) {
  std::string why;
  bool ok = counters_are(bench, expected, why);
  expect(name, ok, why);
}

void sequencing_tests() {
  // in order on A, B a delayed copy
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 1, 10);
    t.send(0, 0, 101, 2, 20);
    t.send(0, 0, 103, 1, 30);
    t.send(1, 0, 100, 1, 30);
    t.send(1, 0, 101, 2, 40);
    t.send(1, 0, 103, 1, 50);
    t.model.run_until(1000);
    expect_records("in_order", t, 0, {data_text(0, 0, 100, 1, 0), data_text(0, 0, 101, 2, 0), data_text(0, 0, 103, 1, 0)});
    expect_counters("in_order_counters", t,
                    {{"A.FRAMES", 3}, {"A.RECORD", 3}, {"B.FRAMES", 3}, {"B.DUPLICATE", 3}, {"REC_DATA", 3}});
    ChannelView view = t.model.channel(0);
    expect("in_order_state", view.mode == Mode::run && view.e == 104 && t.model.requests().empty());
  }

  // duplicates, whole and partial
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 2, 10);
    t.send(1, 0, 100, 1, 20);
    t.send(1, 0, 101, 2, 30);
    t.send(0, 0, 102, 1, 40);
    t.send(0, 0, 100, 2, 50);
    t.model.run_until(1000);
    expect_records("duplicates", t, 0, {data_text(0, 0, 100, 2, 0), data_text(0, 1, 101, 2, 1)});
    expect_counters("duplicates_counters", t,
                    {{"A.FRAMES", 3}, {"A.RECORD", 1}, {"A.DUPLICATE", 2}, {"B.FRAMES", 2}, {"B.RECORD", 1},
                     {"B.DUPLICATE", 1}, {"REC_DATA", 2}});
  }

  // A loses 101 and holds 102; B fills the gap inside the skew window
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 1, 10);
    t.send(0, 0, 102, 1, 30);
    t.model.run_until(40);
    ChannelView waiting = t.model.channel(0);
    t.send(1, 0, 100, 1, 40);
    t.send(1, 0, 101, 1, 50);
    t.send(1, 0, 102, 1, 60);
    t.model.run_until(1000);
    expect_records("gap_filled_by_other_line", t, 0,
                   {data_text(0, 0, 100, 1, 0), data_text(0, 1, 101, 1, 0), data_text(0, 0, 102, 1, 0)});
    expect_counters("gap_filled_counters", t,
                    {{"A.FRAMES", 2}, {"A.RECORD", 2}, {"B.FRAMES", 3}, {"B.RECORD", 1}, {"B.DUPLICATE", 2},
                     {"REC_DATA", 3}});
    expect("gap_filled_wait", waiting.mode == Mode::wait && waiting.e == 101 && waiting.held[0] == 1 &&
                                  waiting.deadline == std::optional<uint64_t>(84) && t.model.channel(0).mode == Mode::run);
  }

  // packets cut differently on the two lines
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 3, 10);
    t.send(1, 0, 100, 2, 20);
    t.send(1, 0, 102, 3, 30);
    t.send(0, 0, 103, 3, 40);
    t.send(1, 0, 105, 2, 50);
    t.model.run_until(1000);
    expect_records("skip_cut_differently", t, 0,
                   {data_text(0, 0, 100, 3, 0), data_text(0, 1, 102, 3, 1), data_text(0, 0, 103, 3, 2),
                    data_text(0, 1, 105, 2, 1)});
    Bytes payload = t.model.records(0)[1].record.payload;
    expect("skip_payload_whole", payload == message_blocks({message_for(0, 102, 20), message_for(0, 103, 20),
                                                            message_for(0, 104, 20)}));
  }

  // a held head that covers E is forwarded with a skip
  {
    Bench t;
    t.open(1);
    t.send(0, 1, 101, 3, 10);
    t.send(1, 1, 100, 2, 20);
    t.model.run_until(1000);
    expect_records("skip_reexamined", t, 1, {data_text(1, 1, 100, 2, 0), data_text(1, 0, 101, 3, 1)});
  }

  // after the gap report, line A's head is taken while it starts at or below E, even where line
  // B's head starts at E too
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 101, 2, 10);
    t.send(0, 0, 103, 2, 14);
    t.send(1, 0, 103, 2, 18);
    t.model.run_until(1000);
    expect_records("reexamine_line_a_first", t, 0,
                   {gap_text(0, 100, 101), data_text(0, 0, 101, 2, 0), data_text(0, 0, 103, 2, 0)});
    expect_counters("reexamine_line_a_first_counters", t,
                    {{"A.FRAMES", 2}, {"A.RECORD", 2}, {"B.FRAMES", 1}, {"B.DUPLICATE", 1}, {"REC_DATA", 2},
                     {"REC_GAP", 1}, {"MSG_LOST", 1}});
  }

  // frames matched before their channel ended and decided after it, and frames matched before
  // their channel was turned off
  {
    Bench t;
    t.open(0);
    t.open(1);
    t.send(0, 0, 100, 2, 10);
    t.end(0, 0, 102, 20);
    t.send(1, 0, 100, 3, 22);
    t.heartbeat(1, 0, 103, 23);
    t.send(0, 0, 102, 1, 30);
    t.send(0, 1, 100, 2, 40);
    t.heartbeat(1, 1, 102, 41);
    t.model.set_ctrl(1, false, false, false, 42);
    t.send(0, 1, 102, 2, 50);
    t.model.run_until(1000);
    expect_records("decided_after_end", t, 0, {data_text(0, 0, 100, 2, 0), end_text(0, 102)});
    expect_counters("decided_after_end_counters", t,
                    {{"A.FRAMES", 5}, {"A.RECORD", 1}, {"A.CONTROL", 1}, {"A.ERR_CHANNEL", 2}, {"A.DRAIN", 1},
                     {"B.FRAMES", 3}, {"B.CONTROL", 1}, {"B.DUPLICATE", 1}, {"B.DRAIN", 1}, {"REC_DATA", 1},
                     {"REC_END", 1}});
  }

  // a heartbeat shows the gap; the window ends at 24 + 50
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 1, 10);
    t.heartbeat(0, 0, 103, 20);
    t.model.run_until(73);
    bool waiting = t.model.channel(0).mode == Mode::wait && t.model.records(0).size() == 1;
    t.model.run_until(74);
    t.send(1, 0, 101, 1, 100);
    t.model.run_until(1000);
    expect_records("heartbeat_reveals_gap", t, 0, {data_text(0, 0, 100, 1, 0), gap_text(0, 101, 103)},
                   "gap not at cycle 74 after a wait", waiting && t.model.records(0)[1].cycle == 74);
    expect_counters("heartbeat_counters", t,
                    {{"A.FRAMES", 2}, {"A.RECORD", 1}, {"A.CONTROL", 1}, {"B.FRAMES", 1}, {"B.DUPLICATE", 1},
                     {"REC_DATA", 1}, {"REC_GAP", 1}, {"MSG_LOST", 2}});
  }

  // both lines past E: the gap is definite at once
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 101, 1, 10);
    t.send(1, 0, 102, 1, 20);
    t.model.run_until(24);
    expect_records("both_past_gap", t, 0,
                   {gap_text(0, 100, 101), data_text(0, 0, 101, 1, 0), data_text(0, 1, 102, 1, 0)});
  }

  // review case FR3: with the re-examination taken first, 101 is forwarded once from A and no gap follows
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 101, 1, 10);
    t.send(0, 0, 102, 1, 14);
    t.send(1, 0, 100, 1, 20);
    t.send(1, 0, 101, 1, 24);
    t.send(1, 0, 103, 1, 28);
    t.model.run_until(5000);
    expect_records("review_fr3", t, 0,
                   {data_text(0, 1, 100, 1, 0), data_text(0, 0, 101, 1, 0), data_text(0, 0, 102, 1, 0),
                    data_text(0, 1, 103, 1, 0)});
    expect("review_fr3_no_gap", t.count(GlobalCounter::rec_gap) == 0 && t.count(1, LineCounter::duplicate) == 1 &&
                                    t.model.channel(0).e == 104);
  }

  // the same packets when both copies of 101 end in one cycle: any order tiles
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 101, 1, 10);
    t.send(0, 0, 102, 1, 20);
    t.send(1, 0, 100, 1, 20);
    t.send(1, 0, 101, 1, 24);
    t.send(1, 0, 103, 1, 24);
    t.model.run_until(5000);
    t.records(0);
    expect("same_cycle_copies", t.checker.ok() && t.checker.next(0) == std::optional<uint64_t>(104) &&
                                    t.count(GlobalCounter::rec_gap) == 0 && t.accounted());
  }
}

void window_tests() {
  // the window restarts when E moves: no gap at 64, the gap at 54 + 50
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 102, 1, 10);
    t.send(1, 0, 100, 1, 50);
    t.model.run_until(103);
    bool waiting = t.model.channel(0).mode == Mode::wait && t.model.records(0).size() == 1;
    t.model.run_until(1000);
    expect_records("window_restarts", t, 0,
                   {data_text(0, 1, 100, 1, 0), gap_text(0, 101, 102), data_text(0, 0, 102, 1, 0)},
                   "waiting at 103, gap at 104", waiting && t.model.records(0)[1].cycle == 104);
  }

  // a learning channel started by a heartbeat, and one started by an end packet
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.learn = true;
    t.open(0, s);
    t.open(1, [&] {
      ChannelSettings one = t.settings(1);
      one.learn = true;
      return one;
    }());
    t.heartbeat(0, 0, 700, 10);
    t.send(1, 0, 700, 2, 20);
    t.end(0, 1, 900, 10);
    t.model.run_until(100);
    t.checker.start(0, 700);
    t.checker.start(1, 900);
    std::vector<std::string> one = t.records(1);
    expect_records("learn_from_heartbeat", t, 0, {data_text(0, 1, 700, 2, 0)}, "end record at once on channel 1",
                   one == std::vector<std::string>{end_text(1, 900)} && t.model.channel(1).mode == Mode::ended);
  }
}

void retransmission_tests() {
  // gap reported after the retries; requests at 44, 1044 and 2044, gap at 3044
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.retx = true;
    t.open(0, s);
    t.send(0, 0, 100, 1, 10);
    t.send(0, 0, 103, 1, 20);
    t.send(1, 0, 100, 1, 30);
    t.send(1, 0, 103, 1, 40);
    t.model.run_until(3043);
    bool recovering = t.model.channel(0).mode == Mode::recover && t.model.records(0).size() == 1;
    t.model.run_until(10000);
    expect_records("gap_after_retries", t, 0,
                   {data_text(0, 0, 100, 1, 0), gap_text(0, 101, 103), data_text(0, 0, 103, 1, 0)},
                   "still recovering at 3043 and gap at 3044",
                   recovering && t.model.records(0)[1].cycle == 3044);
    expect_counters("gap_after_retries_counters", t,
                    {{"A.FRAMES", 2}, {"A.RECORD", 2}, {"B.FRAMES", 2}, {"B.DUPLICATE", 2}, {"REC_DATA", 2},
                     {"REC_GAP", 1}, {"MSG_LOST", 2}, {"REQUESTS", 3}, {"RETX_TIMEOUT", 3}});
    const std::vector<RequestOut>& requests = t.model.requests();
    bool ok = requests.size() == 3;
    const uint64_t cycles[] = {44, 1044, 2044};
    for (size_t i = 0; ok && i < 3; i++) {
      const Request& r = requests[i].request;
      ok = requests[i].cycle == cycles[i] && requests[i].channel == 0 && r.first == 101 && r.count == 2;
      ok = ok && r.dst_ip == 0x0a640000 && r.dst_port == 7000 && r.src_ip == 0x0a000002 && r.src_port == 6000;
      ok = ok && r.session == t.session && r.dst_mac == mac_bytes(0x0a0b0c0d0e0fULL) &&
           r.src_mac == mac_bytes(0x020000000002ULL);
      Request back;
      ok = ok && parse_request(build_request(r), back).empty() && back == r;
    }
    expect("gap_after_retries_requests", ok);
  }

  // the server answers on B; a late answer and one outside the gap are duplicates
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.retx = true;
    t.open(0, s);
    t.send(0, 0, 100, 1, 10);
    t.send(0, 0, 103, 1, 20);
    t.send(1, 0, 100, 1, 30);
    t.send(1, 0, 103, 1, 40);
    t.send_retx(1, 0, 101, 2, 500);
    t.send_retx(0, 0, 101, 2, 600);
    t.send_retx(0, 0, 110, 1, 610);
    t.model.run_until(10000);
    expect_records("retx_fills_gap", t, 0,
                   {data_text(0, 0, 100, 1, 0), data_text(0, 3, 101, 2, 0), data_text(0, 0, 103, 1, 0)});
    expect_counters("retx_fills_gap_counters", t,
                    {{"A.FRAMES", 4}, {"A.RECORD", 2}, {"A.DUPLICATE", 2}, {"A.RETX", 2}, {"B.FRAMES", 3},
                     {"B.RECORD", 1}, {"B.DUPLICATE", 2}, {"B.RETX", 1}, {"REC_DATA", 3}, {"REQUESTS", 1}});
  }

  // a partial answer restarts the count: the next request leaves a timeout after it
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.retx = true;
    t.open(0, s);
    t.send(0, 0, 100, 1, 10);
    t.send(0, 0, 103, 1, 20);
    t.send(1, 0, 100, 1, 30);
    t.send(1, 0, 103, 1, 40);
    t.send_retx(0, 0, 101, 1, 500);
    t.send_retx(0, 0, 102, 1, 2000);
    t.model.run_until(10000);
    expect_records("retx_partial_answer", t, 0,
                   {data_text(0, 0, 100, 1, 0), data_text(0, 2, 101, 1, 0), data_text(0, 2, 102, 1, 0),
                    data_text(0, 0, 103, 1, 0)});
    const std::vector<RequestOut>& requests = t.model.requests();
    expect("retx_partial_requests", requests.size() == 2 && requests[0].cycle == 44 && requests[0].request.first == 101 &&
                                        requests[0].request.count == 2 && requests[1].cycle == 1504 &&
                                        requests[1].request.first == 102 && requests[1].request.count == 1 &&
                                        t.count(GlobalCounter::retx_timeout) == 1);
  }

  // RETX_MAX_COUNT caps a request, and 0 is taken as 1
  {
    Bench t;
    t.global.retx_max_count = 0;
    t.model.set_global(t.global, 3);
    ChannelSettings s = t.settings(0);
    s.retx = true;
    t.open(0, s, 4);
    t.send(0, 0, 105, 1, 10);
    t.send(1, 0, 105, 1, 20);
    t.model.run_until(30);
    expect("retx_max_count_zero", t.model.requests().size() == 1 && t.model.requests()[0].request.first == 100 &&
                                      t.model.requests()[0].request.count == 1);
  }
}

void limit_tests() {
  // held cells over CH_HOLD_LIMIT report the gap at once, even with retransmission on
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.retx = true;
    s.hold_limit = 2;
    t.open(0, s);
    t.send(0, 0, 100, 1, 10);
    t.send(0, 0, 102, 1, 20);
    t.send(0, 0, 103, 1, 30);
    t.send(0, 0, 104, 1, 40);
    t.model.run_until(43);
    ChannelView before = t.model.channel(0);
    t.model.run_until(1000);
    expect_records("hold_limit", t, 0,
                   {data_text(0, 0, 100, 1, 0), gap_text(0, 101, 102), data_text(0, 0, 102, 1, 0),
                    data_text(0, 0, 103, 1, 0), data_text(0, 0, 104, 1, 0)},
                   "gap at 44 with 2 cells held before", before.held_cells == 2 && t.model.records(0)[1].cycle == 44);
    expect("hold_limit_no_request", t.model.requests().empty() && t.model.channel(0).held_cells == 0);
  }

  // 128 descriptors per line: the 129th packet to hold is OVF_HOLD
  {
    Bench t;
    t.global.skew_window = 65535;
    t.model.set_global(t.global, 3);
    t.open(0, 4);
    uint64_t at = 10;
    for (unsigned i = 0; i < 129; i++, at += 4) t.send(0, 0, 101 + i, 1, at);
    t.model.run_until(at + 10);
    ApbResult hold_free = t.model.read(kRegHoldFree, at + 11);
    ApbResult free_cells = t.model.read(kRegFreeCells, at + 11);
    t.send(1, 0, 100, 1, at + 20);
    t.send(1, 0, 229, 1, at + 30);
    t.model.run_until(at + 1000);
    std::vector<std::string> expected{data_text(0, 1, 100, 1, 0)};
    for (unsigned i = 0; i < 128; i++) expected.push_back(data_text(0, 0, 101 + i, 1, 0));
    expected.push_back(data_text(0, 1, 229, 1, 0));
    expect_records("hold_store_full", t, 0, expected, "HOLD_FREE 0 and FREE_CELLS 384 while full",
                   hold_free.data == (128u << 16) && free_cells.data == (384u | (512u << 16)));
    expect_counters("hold_store_full_counters", t,
                    {{"A.FRAMES", 129}, {"A.RECORD", 128}, {"A.OVF_HOLD", 1}, {"B.FRAMES", 2}, {"B.RECORD", 2},
                     {"REC_DATA", 130}});
    expect("hold_store_full_irq", (t.model.irq_status() & kIrqOverflow) != 0);
  }

  // cells of one bank: 22 held packets of 23 cells leave 6 cells, so the 23rd is OVF_CELLS
  {
    Model::Options options;
    options.model_cells = true;
    Bench t(options);
    t.global.skew_window = 65535;
    t.model.set_global(t.global, 3);
    t.open(0, 4);
    auto big = [&](uint64_t seq) {
      FrameSpec spec = t.packet(0, seq, 1);
      spec.payload.resize(1452, 0x11);
      return spec;
    };
    uint64_t at = 10;
    for (unsigned i = 0; i < 23; i++, at += 60) t.model.frame(0, big(101 + i), at);
    t.model.frame(0, t.packet(0, 124, 1), at);
    t.model.run_until(at + 10);
    expect("cells_full", t.count(0, LineCounter::ovf_cells) == 1 && t.model.held_cells(0) == 22 * 23 + 1 &&
                             t.model.read(kRegFreeCells, at + 11).data == (5u | (512u << 16)));
  }
}

void session_tests() {
  // end of session with nothing held
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 1, 10);
    t.end(0, 0, 101, 20);
    t.send(1, 0, 100, 1, 30);
    t.end(1, 0, 101, 40);
    t.model.run_until(1000);
    expect_records("end_of_session", t, 0, {data_text(0, 0, 100, 1, 0), end_text(0, 101)});
    expect_counters("end_of_session_counters", t,
                    {{"A.FRAMES", 2}, {"A.RECORD", 1}, {"A.CONTROL", 1}, {"B.FRAMES", 2}, {"B.ERR_CHANNEL", 2},
                     {"REC_DATA", 1}, {"REC_END", 1}});
    expect("end_of_session_state", t.model.channel(0).mode == Mode::ended && (t.model.irq_status() & kIrqEnd) &&
                                       t.checker.ended(0));
  }

  // end of session with a packet held: the end record waits for it
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 101, 1, 10);
    t.end(0, 0, 102, 20);
    t.model.run_until(25);
    bool held = t.model.records(0).empty() && t.model.channel(0).end == std::optional<uint64_t>(102);
    t.send(1, 0, 100, 1, 30);
    t.send(1, 0, 101, 1, 40);
    t.model.run_until(1000);
    expect_records("end_with_held", t, 0, {data_text(0, 1, 100, 1, 0), data_text(0, 0, 101, 1, 0), end_text(0, 102)},
                   "end stored while held", held);
  }

  // end reached through a gap record
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 101, 1, 10);
    t.end(0, 0, 102, 20);
    t.model.run_until(1000);
    expect_records("end_after_gap", t, 0, {gap_text(0, 100, 101), data_text(0, 0, 101, 1, 0), end_text(0, 102)});
  }

  // turned off while holding, then armed with a lower E
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.start = 100;
    t.global.skew_window = 1000;
    t.model.set_global(t.global, 1);
    t.open(0, s);
    t.send(0, 0, 102, 1, 10);
    t.send(0, 0, 103, 1, 20);
    t.model.set_ctrl(0, false, false, false, 50);
    bool off = t.model.channel(0).mode == Mode::off && t.model.held_cells(0) == 0 &&
               t.model.read(kRegHoldFree, 51).data == (128u | (128u << 16)) && (t.model.irq_status() & kIrqDrained);
    t.send(0, 0, 104, 1, 60);
    s.start = 10;
    t.model.set_channel(0, s, 100);
    t.checker.start(0, 10);
    t.send(0, 0, 10, 1, 110);
    t.model.run_until(1000);
    ApbResult status = t.model.read(channel_reg(0, kChStatus), 1001);
    ApbResult e = t.model.read(channel_reg(0, kChELo), 1002);
    expect_records("off_then_lower_e", t, 0, {data_text(0, 0, 10, 1, 0)}, "drained, then RUN with E 11",
                   off && status.data == 2 && e.data == 11);
    expect_counters("off_then_lower_e_counters", t,
                    {{"A.FRAMES", 4}, {"A.RECORD", 1}, {"A.ERR_CHANNEL", 1}, {"A.DRAIN", 2}, {"REC_DATA", 1}});
  }

  // learned session, then another session
  {
    Bench t;
    ChannelSettings s = t.settings(1);
    s.learn = true;
    t.open(1, s);
    bool armed = t.model.channel(1).mode == Mode::armed;
    FrameSpec first = t.packet(1, 5000, 2);
    first.session = session_bytes("LEARNED01");
    t.model.frame(1, first, 10);
    FrameSpec other = t.packet(1, 5002, 1);
    other.session = session_bytes("OTHER");
    t.model.frame(1, other, 20);
    t.send(1, 1, 5002, 1, 30);
    FrameSpec next = t.packet(1, 5002, 1);
    next.session = session_bytes("LEARNED01");
    t.model.frame(0, next, 40);
    t.model.run_until(1000);
    ApbResult status = t.model.read(channel_reg(1, kChStatus), 1001);
    ApbResult session0 = t.model.read(channel_reg(1, kChSession0), 1002);
    expect_records("learned_session", t, 1, {data_text(1, 1, 5000, 2, 0), data_text(1, 0, 5002, 1, 0)},
                   "armed, then RUN with the learned bit", armed && status.data == (2u | (1u << 5)) &&
                                                                   session0.data == 0x53455353u);
    expect_counters("learned_session_counters", t,
                    {{"A.FRAMES", 1}, {"A.RECORD", 1}, {"B.FRAMES", 3}, {"B.RECORD", 1}, {"B.ERR_SESSION", 2},
                     {"REC_DATA", 2}});
    expect("learned_session_record", t.model.records(1)[0].record.session == session_bytes("LEARNED01"));
  }

  // a retransmission neither arms a learning channel nor sets its E
  {
    Bench t;
    ChannelSettings s = t.settings(0);
    s.learn = true;
    t.open(0, s);
    t.send_retx(0, 0, 300, 1, 10);
    FrameSpec beat = t.control(0, 300, kCountHeartbeat);
    beat.to = t.packet(0, 300, 1, true).to;
    t.model.frame(0, beat, 20);
    t.model.run_until(30);
    bool armed = t.model.channel(0).mode == Mode::armed && !t.model.channel(0).learned;
    t.send(1, 0, 200, 1, 40);
    t.model.run_until(100);
    t.checker.start(0, 200);
    expect_records("retx_while_armed", t, 0, {data_text(0, 1, 200, 1, 0)}, "still armed after the answers", armed);
    expect_counters("retx_while_armed_counters", t,
                    {{"A.FRAMES", 2}, {"A.DUPLICATE", 2}, {"A.RETX", 2}, {"B.FRAMES", 1}, {"B.RECORD", 1},
                     {"REC_DATA", 1}});
  }

  // both lines send an end packet: the first decided is stored
  {
    Bench t;
    t.open(0);
    t.send(0, 0, 100, 1, 10);
    t.end(0, 0, 102, 20);
    t.end(1, 0, 103, 30);
    t.model.run_until(1000);
    expect_records("end_on_both_lines", t, 0, {data_text(0, 0, 100, 1, 0), gap_text(0, 101, 102), end_text(0, 102)});
    expect("end_on_both_lines_control", t.count(0, LineCounter::control) == 1 && t.count(1, LineCounter::control) == 1);
  }

  // programmed session
  {
    Bench t;
    t.open(0);
    FrameSpec wrong = t.packet(0, 100, 1);
    wrong.fault = Fault::wrong_session;
    t.model.frame(0, wrong, 10);
    t.send(0, 0, 100, 1, 20);
    t.model.run_until(100);
    expect_records("wrong_session", t, 0, {data_text(0, 0, 100, 1, 0)});
    expect("wrong_session_count", t.count(0, LineCounter::err_session) == 1 && (t.model.irq_status() & kIrqError));
  }
}

void classification_tests() {
  // every error class through the model, on a running channel
  struct Case {
    Fault fault;
    const char* counter;
  };
  const Case cases[] = {
      {Fault::tuser, "ERR_TUSER"},         {Fault::not_ipv4, "ERR_PROTO"},
      {Fault::not_udp, "ERR_PROTO"},       {Fault::two_tags, "ERR_PROTO"},
      {Fault::bad_version, "ERR_IPV4"},    {Fault::short_ihl, "ERR_IPV4"},
      {Fault::bad_checksum, "ERR_IPV4"},   {Fault::more_fragments, "ERR_FRAG"},
      {Fault::fragment_offset, "ERR_FRAG"}, {Fault::too_long, "ERR_LENGTH"},
      {Fault::too_short, "ERR_LENGTH"},    {Fault::udp_length, "ERR_LENGTH"},
      {Fault::truncated, "ERR_LENGTH"},    {Fault::wrong_session, "ERR_SESSION"},
      {Fault::no_channel, "ERR_CHANNEL"},
  };
  for (const Case& c : cases) {
    Bench t;
    t.open(0);
    FrameSpec spec = t.packet(0, 100, 2);
    spec.fault = c.fault;
    spec.vlan = 9;
    spec.ihl = 8;
    t.model.frame(1, spec, 10);
    t.send(1, 0, 100, 1, 20);
    t.model.run_until(100);
    std::string name = std::string("classify_") + fault_name(c.fault);
    std::string why;
    bool ok = counters_are(t, {{"B.FRAMES", 2}, {"B.RECORD", 1}, {std::string("B.") + c.counter, 1}, {"REC_DATA", 1}},
                           why);
    std::vector<std::string> got = t.records(0);
    if (ok && got != std::vector<std::string>{data_text(0, 1, 100, 1, 0)}) {
      ok = false;
      why = "records " + join(got);
    }
    if (ok && !(t.model.irq_status() & kIrqError)) {
      ok = false;
      why = "no ERROR status";
    }
    expect(name, ok, why);
  }

  // a channel that is off, and a duplicate found at the header
  {
    Bench t;
    t.open(0);
    t.send(0, 1, 100, 1, 10);
    t.send(0, 0, 100, 1, 20);
    t.send(0, 0, 100, 1, 30);
    t.model.run_until(100);
    expect_counters("classify_off_and_duplicate", t,
                    {{"A.FRAMES", 3}, {"A.RECORD", 1}, {"A.DUPLICATE", 1}, {"A.ERR_CHANNEL", 1}, {"REC_DATA", 1}});
  }

  // lowest channel wins; a retransmission is matched by its server and counted as RETX
  {
    Bench t;
    ChannelSettings s2 = t.settings(2);
    s2.group_ip = t.settings(5).group_ip;
    s2.group_port = t.settings(5).group_port;
    t.open(5);
    t.open(2, s2);
    t.open(3);
    t.send(0, 5, 100, 1, 10);
    t.send_retx(0, 3, 100, 1, 20);
    t.model.run_until(100);
    bool ok = t.model.records(2).size() == 1 && t.model.records(5).empty() && t.model.records(3).size() == 1 &&
              t.model.records(3)[0].record.source == kSourceRetxA && t.count(0, LineCounter::retx) == 1;
    t.model.set_ctrl(2, false, false, false, 200);
    t.send(0, 5, 100, 1, 210);
    t.model.run_until(300);
    ok = ok && t.model.records(5).size() == 1 && t.model.records(5)[0].record.seq == 100;
    expect("channel_match_priority", ok);
  }
}

void register_tests() {
  Bench t;
  bool ok = t.model.read(kRegId, 10).data == kFeedId && t.model.read(kRegParam, 10).data == (32u | (512u << 8));
  ok = ok && t.model.read(kRegOwnIp, 10).data == 0x0a000002 && t.model.read(kRegOwnMacHi, 10).data == 0x0200 &&
       t.model.read(kRegOwnMacLo, 10).data == 0x00000002 && t.model.read(kRegRetxLimits, 10).data == (1000u << 16 | 2);
  ok = ok && t.model.write(kRegId, 1, 10).slverr && t.model.write(kRegFreeCells, 1, 10).slverr &&
       t.model.read(0x040, 10).slverr && t.model.read(0x240, 10).slverr && t.model.read(0x7fc, 10).slverr &&
       t.model.read(channel_reg(3, 0x2c), 10).slverr && t.model.read(channel_reg(3, 0x3c), 10).slverr &&
       t.model.write(channel_reg(3, kChELo), 1, 10).slverr && t.model.write(counter_reg(0), 1, 10).slverr;
  ok = ok && !t.model.read(channel_reg(31, kChEHi), 10).slverr && !t.model.read(counter_reg(39) + 4, 10).slverr;
  ok = ok && t.model.read(kRegParam, 10).data == 0x00020020 && t.model.read(kRegFreeCells, 10).data == 0x02000200 &&
       t.model.read(kRegHoldFree, 10).data == 0x00800080 && t.model.read(0x044, 10).data == 0 &&
       t.model.read(channel_reg(0, kChStatus), 10).data == 0;
  expect("registers_map", ok);

  // field widths and session byte order
  t.model.write(kRegSkewWindow, 0xffffffff, 20);
  t.model.write(kRegRetxTimeout, 0xffffffff, 20);
  t.model.write(channel_reg(4, kChHoldLimit), 0xffffffff, 20);
  t.model.write(channel_reg(4, kChSession2), 0xffffffff, 20);
  t.model.write(channel_reg(4, kChCtrl), 0xfffffff8, 20);
  ok = t.model.read(kRegSkewWindow, 21).data == 0xffff && t.model.read(kRegRetxTimeout, 21).data == 0xfffff &&
       t.model.read(channel_reg(4, kChHoldLimit), 21).data == 0x7ff &&
       t.model.read(channel_reg(4, kChSession2), 21).data == 0xffff0000u &&
       t.model.read(channel_reg(4, kChCtrl), 21).data == 0 && t.model.channel(4).mode == Mode::off;
  ChannelSettings s = t.settings(6);
  t.open(6, s, 30);
  ok = ok && t.model.read(channel_reg(6, kChSession0), 31).data == 0x53455353u &&
       t.model.read(channel_reg(6, kChSession2), 31).data == 0x30310000u && t.model.channel(6).session == t.session;
  expect("registers_fields", ok);

  // counters: the low read loads the held word; CNT_CLR clears both
  t.send(1, 6, 100, 1, 40);
  t.model.run_until(100);
  uint32_t low = t.model.read(counter_reg(counter_index(1, LineCounter::record)), 101).data;
  uint32_t high = t.model.read(counter_reg(0) + 4, 102).data;
  uint32_t irq_before = t.model.irq_status();
  t.model.write(kRegIrqEnable, kIrqGap, 103);
  bool irq_masked = !t.model.irq();
  t.model.write(kRegCtrl, kCtrlCntClr, 104);
  ok = low == 1 && high == 0 && t.model.counter(1, LineCounter::record) == 0 && t.model.read(kRegCtrl, 105).data == 0;
  expect("registers_counters", ok && irq_before == 0 && irq_masked);

  // status bits are sticky until written with ones
  FrameSpec bad = t.packet(6, 101, 1);
  bad.fault = Fault::bad_checksum;
  t.model.frame(0, bad, 110);
  t.model.run_until(200);
  bool error = t.model.irq_status() == kIrqError && !t.model.irq();
  t.model.write(kRegIrqEnable, kIrqError, 201);
  bool raised = t.model.irq() && t.model.read(kRegIrqStatus, 202).data == kIrqError;
  t.model.write(kRegIrqStatus, kIrqGap, 203);
  bool kept = t.model.irq();
  t.model.write(kRegIrqStatus, kIrqError, 204);
  expect("registers_irq", error && raised && kept && !t.model.irq() && t.model.irq_status() == 0);
}

// random traffic on four channels with common losses and a server; only invariants are checked
void random_tests() {
  for (unsigned seed = 1; seed <= 4; seed++) {
    Bench t;
    t.global.skew_window = 200;
    t.global.retx_timeout = 2000;
    t.global.retx_retries = 2;
    t.global.retx_max_count = 8;
    t.model.set_global(t.global, 1);
    for (unsigned c = 0; c < 4; c++) {
      ChannelSettings s = t.settings(c);
      s.retx = c >= 2;
      s.hold_limit = c == 1 ? 40 : 2047;
      t.open(c, s);
    }

    uint64_t state = seed * 0x9e3779b97f4a7c15ULL;
    auto random = [&state](uint64_t range) {
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state % range;
    };

    // one packet list per channel, sent on both lines with a fixed skew and independent losses
    struct Send {
      uint64_t at;
      unsigned line;
      FrameSpec spec;
    };
    std::vector<Send> sends;
    std::array<uint64_t, kNumLines> clock{10, 10 + random(300)};
    std::array<uint64_t, 4> next{100, 100, 100, 100};
    for (unsigned i = 0; i < 1200; i++) {
      unsigned c = static_cast<unsigned>(random(4));
      bool beat = random(20) == 0;
      unsigned count = beat ? 0 : 1 + static_cast<unsigned>(random(5));
      FrameSpec spec = beat ? t.control(c, next[c], kCountHeartbeat) : t.packet(c, next[c], count);
      next[c] += count;
      bool common = random(100) == 0;
      for (unsigned line = 0; line < kNumLines; line++) {
        clock[line] += 4 + random(8);
        if (common || random(50) == 0) continue;
        sends.push_back({clock[line], line, spec});
      }
    }
    for (unsigned c = 0; c < 4; c++)
      for (unsigned line = 0; line < kNumLines; line++)
        sends.push_back({clock[line] + 10 + c, line, t.control(c, next[c], kCountEnd)});

    // the server answers every request after 500 cycles, sometimes only in part
    std::stable_sort(sends.begin(), sends.end(), [](const Send& a, const Send& b) { return a.at < b.at; });
    std::multimap<uint64_t, Send> answers;
    size_t seen_requests = 0;
    size_t at = 0;
    while (at < sends.size() || !answers.empty()) {
      bool from_answers = !answers.empty() && (at == sends.size() || answers.begin()->first < sends[at].at);
      Send send = from_answers ? answers.begin()->second : sends[at];
      if (from_answers) {
        answers.erase(answers.begin());
      } else {
        at++;
      }
      t.model.run_until(send.at - 1);
      t.model.frame(send.line, send.spec, send.at);

      const std::vector<RequestOut>& requests = t.model.requests();
      for (; seen_requests < requests.size(); seen_requests++) {
        const Request& r = requests[seen_requests].request;
        unsigned c = requests[seen_requests].channel;
        uint64_t count = random(4) == 0 ? 1 + random(r.count) : r.count;
        FrameSpec spec = t.packet(c, r.first, static_cast<unsigned>(count), true);
        answers.emplace(requests[seen_requests].cycle + 500, Send{0, static_cast<unsigned>(random(2)), spec});
      }
      for (auto& answer : answers) answer.second.at = answer.first;
    }
    t.model.run_until(clock[0] + clock[1] + 100000);

    bool ok = t.accounted();
    std::string why = ok ? "" : "FRAMES differs from the sum of outcomes";
    for (unsigned c = 0; c < 4; c++) {
      t.records(c);
      ok = ok && t.checker.ended(c) && t.checker.next(c) == std::optional<uint64_t>(next[c]) &&
           t.checker.delivered(c) + t.checker.lost(c) == next[c] - 100;
      ok = ok && t.model.channel(c).mode == Mode::ended;
    }
    if (!t.checker.ok()) why = t.checker.errors().front();
    if (ok && why.empty() && t.model.held_packets(0) + t.model.held_packets(1) != 0) why = "packets still held";
    if (!ok && why.empty()) why = "a channel did not reach its end";
    expect("random_invariants_seed" + std::to_string(seed), ok && why.empty(), why);
  }
}

Record data_record(unsigned c, uint64_t s, unsigned count, unsigned skip) {
  Record r;
  r.type = kRecordData;
  r.channel = static_cast<uint8_t>(c);
  r.seq = s;
  r.count = static_cast<uint16_t>(count);
  r.skip = static_cast<uint16_t>(skip);
  std::vector<Bytes> messages;
  for (unsigned i = 0; i < count; i++) messages.push_back(message_for(c, s + i, 20));
  r.payload = message_blocks(messages);
  r.payload_bytes = static_cast<uint16_t>(r.payload.size());
  return r;
}

Record gap_record(unsigned c, uint64_t first, uint64_t end) {
  Record r;
  r.type = kRecordGap;
  r.channel = static_cast<uint8_t>(c);
  r.seq = first;
  r.first_lost = first;
  r.lost_count = end - first;
  return r;
}

void checker_tests() {
  auto fresh = []() {
    StreamChecker checker;
    checker.set_contents(
        [](unsigned c, uint64_t seq, const Bytes& message) { return message == message_for(c, seq, 20); });
    checker.start(0, 100);
    return checker;
  };

  StreamChecker good = fresh();
  good.record(data_record(0, 100, 2, 0));
  good.record(data_record(0, 101, 3, 1));
  good.record(gap_record(0, 104, 110));
  good.record(data_record(0, 110, 1, 0));
  Record end;
  end.type = kRecordEnd;
  end.seq = 111;
  good.record(end);
  expect("checker_accepts", good.ok() && good.delivered(0) == 5 && good.lost(0) == 6 && good.ended(0));

  StreamChecker overlap = fresh();
  overlap.record(data_record(0, 100, 2, 0));
  overlap.record(data_record(0, 101, 2, 0));
  StreamChecker hole = fresh();
  hole.record(data_record(0, 100, 2, 0));
  hole.record(data_record(0, 103, 1, 0));
  StreamChecker gap_off = fresh();
  gap_off.record(gap_record(0, 101, 102));
  StreamChecker after_end = fresh();
  end.seq = 100;
  after_end.record(end);
  after_end.record(data_record(0, 100, 1, 0));
  StreamChecker content = fresh();
  Record changed = data_record(0, 100, 2, 0);
  changed.payload[30] ^= 1;
  content.record(changed);
  StreamChecker blocks = fresh();
  Record cut = data_record(0, 100, 2, 0);
  cut.count = 3;
  blocks.record(cut);
  StreamChecker missing_end = fresh();
  missing_end.record(data_record(0, 100, 1, 0));
  missing_end.expect_ended(0);
  expect("checker_rejects", !overlap.ok() && !hole.ok() && !gap_off.ok() && !after_end.ok() && !content.ok() &&
                                !blocks.ok() && !missing_end.ok());
}


}  // namespace

int main() {
  frame_tests();
  sequencing_tests();
  window_tests();
  retransmission_tests();
  limit_tests();
  session_tests();
  classification_tests();
  register_tests();
  checker_tests();
  random_tests();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
