#pragma once

#include <deque>
#include <map>

#include "tb_env.h"

namespace tb {

struct StreamConfig {
  int streams = 16;
  int ring_lines = 48;
  int desc_slots = 4;
  int min_payload = 1;
  int max_payload = 16;
  double relaxed_percent = 20;
  double desc_stash_percent = 50;
  double snoop_percent = 5;
  int pollers = 4;
  int poll_min = 200;
  int poll_max = 600;
  int backlog = 6;
  uint64_t batches = 0;  // 0: no limit
};

// use case 1: payload lines then a descriptor on each of 16 IDs, polled by four agents
class Streams {
 public:
  Streams(Env& env, const StreamConfig& config);

  void stop() { generating_ = false; }
  bool done() const;
  uint64_t batches() const { return generated_; }
  uint64_t lines() const { return lines_generated_; }
  uint64_t descriptors_seen() const { return descriptors_seen_; }
  uint64_t lines_checked() const { return lines_checked_; }
  uint64_t snoops_scheduled() const { return snoops_scheduled_; }
  int id_of(int stream) const { return (stream * 5 + 3) % kNumIds; }

 private:
  struct Batch {
    int stream;
    uint64_t seq;
    int first;
    int count;
    std::vector<Line> payload;
    Line descriptor;
    bool certain = true;
    bool complete = false;
  };
  struct Writer {
    uint64_t seq;
    const Batch* batch;
    int index;  // payload index, -1 for the descriptor
  };
  struct Stream {
    uint64_t next_seq = 0;
    int next_pos = 0;
    std::deque<std::pair<int, bool>> b_order;  // batch index and descriptor flag, AW order
    std::vector<std::vector<Writer>> payload_writers;
    std::vector<std::vector<Writer>> desc_writers;
  };
  struct Poller {
    uint64_t expected = 0;
    uint64_t next_poll = 0;
    bool busy = false;
  };

  uint64_t payload_line(int stream, int pos) const;
  uint64_t desc_line(int stream, int slot) const;
  void generate(uint64_t cycle);
  void poll(int agent, int stream, uint64_t cycle);
  void seen_descriptor(int agent, int stream, const Line& data, uint64_t cycle);
  void check_line(int agent, int stream, uint64_t seq, uint64_t line, const Line& seen,
                  const std::vector<Writer>& writers, const char* what, int pos);
  void on_reset(uint64_t cycle);

  Env& env_;
  StreamConfig config_;
  Rng rng_;
  bool generating_ = true;
  std::vector<Stream> streams_;
  std::deque<Batch> batches_;
  std::vector<std::vector<Poller>> pollers_;
  uint64_t generated_ = 0;
  uint64_t lines_generated_ = 0;
  uint64_t descriptors_seen_ = 0;
  uint64_t lines_checked_ = 0;
  uint64_t snoops_scheduled_ = 0;
  uint64_t reads_open_ = 0;
};

// use case 2: aligned 4 to 16 line bursts on 16 IDs
struct RateConfig {
  uint64_t lines = 20000;
  double snoop_percent = 0;
  int min_lines = 4;
  int max_lines = 16;
  int ids = 16;
  int backlog = 8;
  uint64_t base_line = 0x40000000;
};

class RateTraffic {
 public:
  RateTraffic(Env& env, const RateConfig& config);
  bool generated_all() const { return lines_queued_ >= config_.lines; }
  uint64_t lines_queued() const { return lines_queued_; }
  uint64_t snoops() const { return snoops_; }
  void stop_snoops() { config_.snoop_percent = 0; }

 private:
  Env& env_;
  RateConfig config_;
  Rng rng_;
  uint64_t lines_queued_ = 0;
  uint64_t next_line_ = 0;
  uint64_t snoops_ = 0;
};

}  // namespace tb
