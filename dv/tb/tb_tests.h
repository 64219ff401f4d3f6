#pragma once

#include <deque>
#include <map>
#include <set>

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

// write data of every whole line that meets the interface's port conditions for a cut-through,
// checked against 4 cycles from the line's last W beat
class CutCheck {
 public:
  struct Result {
    uint64_t line = 0;
    int id = 0;
    uint64_t beat = 0;
    uint64_t grant = 0;
    uint64_t shown = 0;
    uint64_t posted = 0;
    bool qualified = false;
    // the first condition that the line missed, empty while it qualifies
    std::string missed;
  };

  explicit CutCheck(Env& env);
  // a line that qualified and was never written is an error
  void finish();
  uint64_t qualified() const { return qualified_; }
  uint64_t in_time() const { return in_time_; }
  // every segment with all 64 strobes set, in the order of their last beats
  const std::vector<Result>& results() const { return results_; }
  // the CTRL.STASH_EN that lines split from here on see
  void stash_enabled(bool enabled) { stash_enabled_ = enabled; }

  static constexpr uint64_t kBound = 4;

 private:
  struct Segment {
    int id;
    uint64_t line;
    size_t beats_left;
    uint64_t strobes = 0;
    bool poison = false;
    bool stash = false;
    bool relaxed = false;
    int core = 0;
    int result = -1;
  };
  struct Grant {
    uint64_t line;
    uint64_t cycle;
    int op;
  };

  void judge_beats(uint64_t cycle);
  void judge_post(uint64_t cycle, const WdEvent& event, uint64_t shown, size_t index);
  std::string conditions(const Segment& segment, uint64_t beat, bool inbound, Result& result);
  bool later_in_chain(const Segment& segment, size_t index, uint64_t line);
  std::string snooped_since(uint64_t line, uint64_t grant) const;

  Env& env_;
  bool stash_enabled_ = true;
  std::vector<Segment> segments_;
  std::deque<size_t> w_order_;
  std::map<int, std::set<size_t>> open_by_id_;
  std::map<uint64_t, std::deque<size_t>> open_by_line_;
  std::map<int, Grant> granted_;
  std::map<uint64_t, std::vector<uint64_t>> snoops_;
  // segments whose last beat came in the cycle before, judged once that cycle's handshakes are all in
  std::vector<std::pair<size_t, uint64_t>> last_beats_;
  std::set<size_t> waiting_;
  std::vector<Result> results_;
  uint64_t qualified_ = 0;
  uint64_t in_time_ = 0;
};

}  // namespace tb
