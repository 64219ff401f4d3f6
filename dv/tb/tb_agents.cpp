#include "tb_agents.h"

namespace tb {

void Agents::read_at(int agent, uint64_t line, uint64_t cycle, AgentDone done) {
  scheduled_.emplace(cycle, Action{false, agent, line, 0, Line{}, std::move(done)});
}

void Agents::own_at(int agent, uint64_t line, uint64_t mask, const Line& data, uint64_t cycle, AgentDone done) {
  scheduled_.emplace(cycle, Action{true, agent, line, mask, data, std::move(done)});
}

void Agents::hammer(int agent, uint64_t line, int gap) {
  hammers_.push_back(Hammer{agent, line, gap, 0, std::make_shared<bool>(false)});
}

void Agents::background(double percent, uint64_t first_line, int lines) {
  background_percent_ = percent;
  background_line_ = first_line;
  background_lines_ = lines;
}

void Agents::issue(Action action) {
  outstanding_++;
  AgentDone done = std::move(action.done);
  auto wrapped = [this, done](uint64_t cycle, const Line& data, bool poison) {
    outstanding_--;
    if (done) done(cycle, data, poison);
  };
  if (action.own) {
    home_.agent_own(action.agent, action.line, action.mask, action.data, wrapped);
  } else {
    home_.agent_read(action.agent, action.line, wrapped);
  }
}

void Agents::tick(uint64_t cycle) {
  while (!scheduled_.empty() && scheduled_.begin()->first <= cycle) {
    Action action = std::move(scheduled_.begin()->second);
    scheduled_.erase(scheduled_.begin());
    issue(std::move(action));
  }

  for (size_t i = 0; i < hammers_.size(); i++) {
    Hammer& hammer = hammers_[i];
    if (*hammer.busy || cycle < hammer.next) continue;
    *hammer.busy = true;
    hammer_count_++;
    outstanding_++;
    auto busy = hammer.busy;
    int gap = hammer.gap;
    home_.agent_own(hammer.agent, hammer.line, 0, Line{}, [this, busy, gap, i](uint64_t done_cycle, const Line&, bool) {
      outstanding_--;
      *busy = false;
      if (i < hammers_.size() && hammers_[i].busy == busy) hammers_[i].next = done_cycle + gap;
    });
  }

  if (background_percent_ > 0 && rng_.percent(background_percent_)) {
    Line data;
    rng_.fill(data);
    uint64_t mask = rng_.percent(50) ? kFullMask : rng_.next();
    int agent = 8 + rng_.range(0, 7);
    uint64_t line = background_line_ + rng_.below(background_lines_);
    issue(Action{true, agent, line, mask, data, nullptr});
  }
}

}  // namespace tb
