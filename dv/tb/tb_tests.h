#pragma once

#include <deque>
#include <map>

#include "tb_env.h"

namespace tb {

using TestBody = void (*)(Env& env);

struct TestCase {
  const char* name;
  TestBody body;
  uint64_t watchdog;  // cycles
};

std::vector<TestCase>& all_tests();

struct Register {
  Register(const char* name, TestBody body, uint64_t watchdog) { all_tests().push_back({name, body, watchdog}); }
};

#define TB_TEST(NAME, WATCHDOG)                                \
  static void NAME(Env& env);                                  \
  static const Register register_##NAME(#NAME, NAME, WATCHDOG); \
  static void NAME(Env& env)

// shared steps
void start(Env& env);
bool settle(Env& env, uint64_t limit = 200000);
void note(Env& env, const char* fmt, ...) __attribute__((format(printf, 2, 3)));
void expect(Env& env, bool condition, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
ArEvent read_of(int id, uint64_t addr, int len, int size = 6, int burst = kBurstIncr);
bool wait_b(Env& env, uint64_t count, uint64_t limit = 100000);
// a 64-bit event counter, low word first
uint64_t read_counter(Env& env, int counter);
void cut_through(Env& env, bool stash, bool packets);
// an agent reads each listed line delay cycles after the grant of its first request
void snoop_after_grant(Env& env, std::map<uint64_t, int>& delays, int agent = 4);

// commit bound of full-line writes on some IDs, checked from port events
class BoundCheck {
 public:
  BoundCheck(Env& env, std::vector<int> ids);
  // checks every tracked line; extra covers cycles the home held a channel off
  void check(uint64_t extra = 0);
  uint64_t worst() const { return worst_; }
  // tracked lines that followed a write of the same line on another ID
  uint64_t crossed() const { return crossed_; }

 private:
  struct Segment {
    uint64_t line;
    uint64_t beat = 0;
    uint64_t shown = 0;
    uint64_t posted = 0;
    // post of the line's segment allocated just before, on any ID
    uint64_t line_free = 0;
    bool crossed = false;
  };
  struct Chain {
    std::vector<Segment> segments;
    size_t next_beat = 0;
  };
  Env& env_;
  std::map<int, Chain> chains_;
  // unposted segments of each line in allocation order, with their chain (-1 untracked)
  std::map<uint64_t, std::deque<std::pair<int, size_t>>> unposted_;
  uint64_t worst_ = 0;
  uint64_t crossed_ = 0;
};

}  // namespace tb
