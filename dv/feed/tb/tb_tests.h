#pragma once

#include "tb_env.h"

namespace feedtb {

using TestBody = void (*)(Env& env);

struct TestCase {
  const char* name;
  TestBody body;
  uint64_t watchdog;
};

std::vector<TestCase>& all_tests();

struct Register {
  Register(const char* name, TestBody body, uint64_t watchdog) { all_tests().push_back({name, body, watchdog}); }
};

#define FEED_TEST(NAME, WATCHDOG)                               \
  static void NAME(Env& env);                                   \
  static const Register register_##NAME(#NAME, NAME, WATCHDOG); \
  static void NAME(Env& env)

class Traffic;
struct LostPacket;

// OVF_CELLS, OVF_HOLD and DRAIN stay 0 on both lines
void no_drops(Env& env);
// every message of every channel of the traffic is in a data record
void all_delivered(Env& env, const Traffic& traffic);
// 200,000 packets a line with --full, else the given count
uint64_t sized(Env& env, uint64_t packets, uint64_t full);

// when a packet lost on both lines opened its gap, as the harness sees it: a line past E is
// the last beat of that line's next packet of the channel
struct GapTimes {
  int channel = 0;
  uint64_t seq = 0;
  uint64_t end = 0;
  uint64_t past[kNumLines] = {0, 0};
  bool seen_past[kNumLines] = {false, false};
  uint64_t reached = 0;
  uint64_t open = 0;
  uint64_t definite = 0;
  bool opened = false;
};
std::vector<GapTimes> gap_times(Env& env, const Traffic& traffic);
std::vector<GapTimes> gap_times(Env& env, const std::vector<LostPacket>& losses);
// first record of the channel, after from, that starts at seq; its cycle or 0
uint64_t record_at(Env& env, int channel, uint64_t seq, uint8_t type);

// a data, heartbeat or end packet whose first beat goes no earlier than cycle at
int send_packet(Env& env, int line, int channel, uint64_t seq, uint16_t count, uint64_t at = 0, bool retx = false);
// the packet on line A now and on line B gap cycles later
void send_both(Env& env, int channel, uint64_t seq, uint16_t count, uint64_t gap = 15);
// lines idle, then no record beat for quiet cycles
void settle(Env& env, uint64_t quiet = 200, uint64_t limit = 200000);
uint64_t counter_now(Env& env, int k);

void note(Env& env, const char* fmt, ...) __attribute__((format(printf, 2, 3)));
void expect(Env& env, bool condition, const char* fmt, ...) __attribute__((format(printf, 3, 4)));

}  // namespace feedtb
