#pragma once

#include <deque>
#include <functional>
#include <map>
#include <queue>
#include <set>
#include <unordered_map>
#include <unordered_set>

#include "tb_events.h"
#include "tb_ports.h"


namespace tb {

// one cycle window in which a ready is held low
struct HoldOff {
  uint64_t start;
  uint64_t cycles;
};

struct HomeConfig {
  int grant_latency = 80;
  int read_latency = 80;
  int recall_latency = 12;
  int agent_hold = 24;
  double req_ready_percent = 100;
  double wd_ready_percent = 100;
  double sr_ready_percent = 100;
  std::vector<HoldOff> req_hold;
  std::vector<HoldOff> wd_hold;
  std::vector<HoldOff> sr_hold;
  // snoops of lines the bridge does not hold, per cycle
  double spurious_snoop_percent = 0;
  int miss_limit = 3;
  int hit_limit = 5;
};

struct HomeStats {
  uint64_t requests = 0;
  uint64_t grants = 0;
  uint64_t grants_d = 0;
  uint64_t rd_data = 0;
  uint64_t writes = 0;
  uint64_t stashes = 0;
  uint64_t snoops = 0;
  uint64_t answers[4] = {0, 0, 0, 0};
  int max_latency[4] = {0, 0, 0, 0};
  uint64_t latency_checked = 0;
  uint64_t same_cycle_snoops = 0;
  uint64_t first_post_cycle = 0;
  uint64_t last_post_cycle = 0;
};

// completion of an agent access: data seen and its poison
using AgentDone = std::function<void(uint64_t cycle, const Line& data, bool poison)>;

class Home {
 public:
  Home(Log& log, Observer& observer, uint64_t seed);

  HomeConfig& config() { return config_; }
  const HomeStats& stats() const { return stats_; }
  void clear_stats() { stats_ = HomeStats(); }

  // memory
  const Line& memory(uint64_t line);
  bool poisoned(uint64_t line);
  void preload(uint64_t line, const Line& data, bool poison);
  void initial(uint64_t line, Line& data, bool& poison) const;
  void set_poison(uint64_t line, bool poison);
  bool core_holds(int core, uint64_t line, Line* data = nullptr) const;
  std::vector<uint64_t> touched_lines() const;

  // agent side: read (invalidating snoop of the bridge) or take ownership and write
  void agent_read(int agent, uint64_t line, AgentDone done);
  void agent_own(int agent, uint64_t line, uint64_t mask, const Line& data, AgentDone done);
  void snoop_spurious(uint64_t line);

  // a grant, GRANT_D or RD_DATA (request opcode) for a tag that may not be waiting
  void inject(int op, int tag, uint64_t line, bool poison);

  // one cycle: drive inputs, look at the settled outputs, then act after the edge
  void drive(Ports* dut, uint64_t cycle, bool reset);
  void sample(Ports* dut, uint64_t cycle, bool reset, bool reset_cycle);
  void update(uint64_t cycle);

  bool quiet() const;
  std::string pending_summary() const;
  uint64_t last_progress() const { return last_progress_; }
  bool bridge_owns(uint64_t line) const;
  uint64_t posted_lines() const { return stats_.writes; }

  // listeners: write data (with the cycle it was first shown), grants, snoops, requests and answers
  std::vector<std::function<void(uint64_t cycle, const WdEvent& event, uint64_t shown)>> post_hooks;
  std::vector<std::function<void(uint64_t cycle, uint64_t line, int tag, int op)>> grant_hooks;
  std::vector<std::function<void(uint64_t cycle, uint64_t line, int tag)>> snoop_hooks;
  std::vector<std::function<void(uint64_t cycle, const ReqEvent& event)>> request_hooks;
  std::vector<std::function<void(uint64_t cycle, uint64_t line, int op)>> answer_hooks;
  std::vector<std::function<void(uint64_t cycle, uint64_t line, int tag)>> read_data_hooks;
  int max_grant_latency() const { return max_grant_latency_; }
  // first cycle in which the request that request_hooks are given was presented
  uint64_t request_shown() const { return req_first_; }

 private:
  enum class Kind { BridgeOwn, BridgeOwnData, BridgeRead, AgentRead, AgentOwn };
  enum class Phase { Start, Recall, Snoop, Grant };
  enum class Owner { None, Bridge, Agent };

  struct Txn {
    Kind kind;
    int tag = 0;
    uint64_t accepted = 0;
    int agent = 0;
    uint64_t mask = 0;
    Line data{};
    AgentDone done;
  };

  struct Dir {
    Owner owner = Owner::None;
    int agent = 0;
    uint64_t agent_release = 0;
    uint64_t sharers = 0;
    int owner_tag = -1;
    uint64_t grant_cycle = 0;
    std::deque<Txn> queue;
    bool busy = false;
    Txn current;
    Phase phase = Phase::Start;
    uint64_t ready_at = 0;
    bool request_waiting = false;
    bool upgrade_waiting = false;
    uint64_t last_request_present = 0;
    bool snoop_open = false;
    bool snoop_spurious = false;
    int snoop_tag = -1;
    bool write_seen = false;
    bool wb_pend_wait = false;
  };

  struct Outbound {
    uint64_t due;
    uint64_t order;
    int op;
    int tag;
    uint64_t line;
    Line data;
    bool poison;
    bool injected;
    bool operator>(const Outbound& other) const {
      return due != other.due ? due > other.due : order > other.order;
    }
  };

  struct Snoop {
    int tag;
    uint64_t line;
    uint64_t handshake = 0;
    bool taken = false;
  };

  struct Held {
    bool valid = false;
    uint64_t first = 0;
    uint64_t signature = 0;
  };

  using OutQueue = std::priority_queue<Outbound, std::vector<Outbound>, std::greater<Outbound>>;

  Dir& dir(uint64_t line);
  void activate(uint64_t line) { active_.insert(line); }
  void advance(uint64_t line, Dir& d, uint64_t cycle);
  bool start(uint64_t line, Dir& d, uint64_t cycle);
  void finish_agent(uint64_t line, Dir& d, uint64_t cycle);
  void open_snoop(uint64_t line, Dir& d, bool spurious);
  void snoop_done(uint64_t line, Dir& d);
  void invalidate_sharers(uint64_t line, Dir& d);
  void present_grant(const Outbound& out, uint64_t cycle);
  void accept_request(const ReqEvent& event, uint64_t cycle, uint64_t first);
  void accept_write(const WdEvent& event, uint64_t cycle);
  void accept_answer(const SrEvent& event, uint64_t cycle, uint64_t first);
  void bridge_reset();
  bool ready(double percent, const std::vector<HoldOff>& holds, uint64_t cycle);
  void check_stable(Held& held, bool valid, bool handshake, uint64_t signature, uint64_t cycle, const char* channel);

  Log& log_;
  Observer& observer_;
  Rng rng_;
  HomeConfig config_;
  HomeStats stats_;

  std::unordered_map<uint64_t, Line> memory_;
  std::unordered_map<uint64_t, bool> poison_;
  std::unordered_map<uint64_t, std::pair<Line, bool>> preloaded_;
  std::unordered_map<uint64_t, Dir> dir_;
  std::set<uint64_t> active_;
  std::vector<std::unordered_map<uint64_t, Line>> caches_;

  OutQueue grants_;
  OutQueue read_data_;
  uint64_t order_ = 0;
  bool rsp_busy_ = false;
  Outbound rsp_out_{};
  bool rdd_busy_ = false;
  Outbound rdd_out_{};

  std::deque<Snoop> snoop_queue_;
  bool snp_busy_ = false;
  Snoop snp_out_{};
  std::map<int, Snoop> snoops_open_;
  std::vector<int> free_snoop_tags_;

  std::unordered_set<int> tracker_waiting_;
  std::unordered_set<int> read_waiting_;

  // handshakes seen in sample, applied in update
  bool req_fire_ = false;
  ReqEvent req_event_{};
  uint64_t req_first_ = 0;
  bool wd_fire_ = false;
  WdEvent wd_event_{};
  bool sr_fire_ = false;
  SrEvent sr_event_{};
  uint64_t sr_first_ = 0;
  bool snp_fire_ = false;
  bool rsp_fire_ = false;
  bool rdd_fire_ = false;

  bool req_ready_ = false;
  bool wd_ready_ = false;
  bool sr_ready_ = false;
  uint64_t sr_ready_low_ = 0;
  Held req_held_;
  Held wd_held_;
  Held sr_held_;

  int max_grant_latency_ = 0;
  std::unordered_map<int, uint64_t> request_cycle_;
  bool in_reset_ = true;
  bool was_reset_cycle_ = false;
  bool sr_ever_held_ = false;
  uint64_t last_sr_handshake_ = 0;
  std::deque<int> snoop_order_;
  uint64_t last_progress_ = 0;
  std::vector<uint64_t> recent_lines_;
};

}  // namespace tb
