#pragma once

#include <map>
#include <memory>

#include "tb_home.h"

namespace tb {

// caching agents behind the home: scheduled reads and writes, and a hammering mode
class Agents {
 public:
  Agents(Home& home, uint64_t seed) : home_(home), rng_(seed) {}

  void tick(uint64_t cycle);
  void read_at(int agent, uint64_t line, uint64_t cycle, AgentDone done = nullptr);
  void own_at(int agent, uint64_t line, uint64_t mask, const Line& data, uint64_t cycle, AgentDone done = nullptr);

  // one agent takes ownership of one line over and over, gap cycles after each grant
  void hammer(int agent, uint64_t line, int gap);
  void stop_hammer() { hammers_.clear(); }
  uint64_t hammer_count() const { return hammer_count_; }

  // other agents writing their own lines now and then
  void background(double percent, uint64_t first_line, int lines);

  size_t pending() const { return scheduled_.size() + outstanding_; }

 private:
  struct Action {
    bool own;
    int agent;
    uint64_t line;
    uint64_t mask;
    Line data;
    AgentDone done;
  };

  void issue(Action action);

  Home& home_;
  Rng rng_;
  std::multimap<uint64_t, Action> scheduled_;
  size_t outstanding_ = 0;

  struct Hammer {
    int agent;
    uint64_t line;
    int gap;
    uint64_t next = 0;
    std::shared_ptr<bool> busy;
  };
  std::vector<Hammer> hammers_;
  uint64_t hammer_count_ = 0;

  double background_percent_ = 0;
  uint64_t background_line_ = 0;
  int background_lines_ = 0;
};

}  // namespace tb
