#include "tb_streams.h"

namespace tb {

namespace {

constexpr uint64_t kDescMagic = 0xD35C0000D35C0000ull;

uint64_t read64(const Line& data, int offset) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value |= static_cast<uint64_t>(data[offset + i]) << (8 * i);
  return value;
}

void write64(Line& data, int offset, uint64_t value) {
  for (int i = 0; i < 8; i++) data[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

}  // namespace

Streams::Streams(Env& env, const StreamConfig& config)
    : env_(env), config_(config), rng_(env.options().seed * 1000003 + 17), streams_(config.streams) {
  for (auto& stream : streams_) {
    stream.payload_writers.resize(config_.ring_lines);
    stream.desc_writers.resize(config_.desc_slots);
  }
  pollers_.assign(config_.pollers, std::vector<Poller>(config_.streams));
  for (auto& agent : pollers_) {
    for (auto& poller : agent) poller.next_poll = rng_.range(0, config_.poll_max);
  }

  env_.tickers.push_back([this](uint64_t cycle) {
    generate(cycle);
    if (env_.in_reset()) return;
    for (int agent = 0; agent < config_.pollers; agent++) {
      for (int stream = 0; stream < config_.streams; stream++) poll(agent, stream, cycle);
    }
  });
  env_.reset_hooks.push_back([this](uint64_t cycle) { on_reset(cycle); });

  env_.axi.aw_hooks.push_back([this](uint64_t cycle, const WriteBurst& burst) {
    if (config_.snoop_percent <= 0) return;
    for (uint64_t line : burst_lines(burst.aw.addr, burst.aw.len, burst.aw.size, burst.aw.burst)) {
      if (!rng_.percent(config_.snoop_percent)) continue;
      snoops_scheduled_++;
      int delay = rng_.range(0, env_.home.config().grant_latency + 40);
      env_.agents.read_at(4 + rng_.range(0, 3), line, cycle + delay);
    }
  });
  env_.axi.b_hooks.push_back([this](uint64_t, int id, int) {
    for (int s = 0; s < config_.streams; s++) {
      if (id_of(s) != id) continue;
      Stream& stream = streams_[s];
      if (stream.b_order.empty()) return;
      auto entry = stream.b_order.front();
      stream.b_order.pop_front();
      if (entry.second) batches_[entry.first].complete = true;
      return;
    }
  });
}

uint64_t Streams::payload_line(int stream, int pos) const {
  return 0x2000000ull + static_cast<uint64_t>(stream) * 0x1000 + static_cast<uint64_t>(pos);
}

uint64_t Streams::desc_line(int stream, int slot) const {
  return 0x3000000ull + static_cast<uint64_t>(stream) * 0x100 + static_cast<uint64_t>(slot);
}

bool Streams::done() const {
  bool finished = !generating_ || (config_.batches && generated_ >= config_.batches);
  return finished && env_.axi.idle() && reads_open_ == 0;
}

void Streams::generate(uint64_t) {
  if (!generating_ || (config_.batches && generated_ >= config_.batches)) return;
  if (env_.axi.queued_writes() >= static_cast<size_t>(config_.backlog)) return;

  int s = static_cast<int>(rng_.below(config_.streams));
  Stream& stream = streams_[s];
  int id = id_of(s);
  Batch batch;
  batch.stream = s;
  batch.seq = stream.next_seq++;
  batch.first = stream.next_pos;
  batch.count = rng_.range(config_.min_payload, config_.max_payload);
  stream.next_pos = (batch.first + batch.count) % config_.ring_lines;
  batch.payload.resize(batch.count);
  for (auto& line : batch.payload) rng_.fill(line);
  rng_.fill(batch.descriptor);
  write64(batch.descriptor, 0, kDescMagic | static_cast<uint64_t>(s));
  write64(batch.descriptor, 8, batch.seq);
  write64(batch.descriptor, 16, static_cast<uint64_t>(batch.first) | static_cast<uint64_t>(batch.count) << 16);
  batches_.push_back(std::move(batch));
  int index = static_cast<int>(batches_.size()) - 1;
  const Batch& stored = batches_.back();

  // payload bursts, split at the ring's end and at random points
  int done = 0;
  while (done < stored.count) {
    int pos = (stored.first + done) % config_.ring_lines;
    int room = std::min(stored.count - done, config_.ring_lines - pos);
    int take = rng_.range(1, room);
    if (rng_.percent(50)) take = room;
    int user = rng_.percent(config_.relaxed_percent) ? 1 << kAwuserRelaxed : 0;
    WriteBurst burst = env_.axi.make_lines(id, payload_line(s, pos), take, user, rng_);
    for (int i = 0; i < take; i++) {
      burst.beats[i].data = stored.payload[done + i];
      stream.payload_writers[pos + i].push_back(Writer{stored.seq, &stored, done + i});
    }
    burst.batch = index;
    stream.b_order.emplace_back(index, false);
    env_.axi.write(std::move(burst));
    done += take;
  }

  // descriptor, strict, sometimes stashed to its poller
  int slot = static_cast<int>(stored.seq % config_.desc_slots);
  int user = 0;
  if (rng_.percent(config_.desc_stash_percent)) {
    user = 1 << kAwuserStash | (s % config_.pollers) << kAwuserCoreLsb;
  }
  WriteBurst desc = env_.axi.make_lines(id, desc_line(s, slot), 1, user, rng_);
  desc.beats[0].data = stored.descriptor;
  desc.batch = index;
  stream.desc_writers[slot].push_back(Writer{stored.seq, &stored, -1});
  stream.b_order.emplace_back(index, true);
  env_.axi.write(std::move(desc));

  generated_++;
  lines_generated_ += stored.count + 1;
}

void Streams::poll(int agent, int s, uint64_t cycle) {
  Poller& poller = pollers_[agent][s];
  if (poller.busy || cycle < poller.next_poll) return;
  poller.next_poll = cycle + rng_.range(config_.poll_min, config_.poll_max);
  uint64_t line = desc_line(s, static_cast<int>(poller.expected % config_.desc_slots));
  Line data;
  if (env_.home.core_holds(agent, line, &data)) {
    seen_descriptor(agent, s, data, cycle);
    return;
  }
  poller.busy = true;
  reads_open_++;
  env_.agents.read_at(agent, line, cycle, [this, agent, s](uint64_t done_cycle, const Line& read, bool) {
    reads_open_--;
    pollers_[agent][s].busy = false;
    seen_descriptor(agent, s, read, done_cycle);
  });
}

void Streams::seen_descriptor(int agent, int s, const Line& data, uint64_t cycle) {
  if (read64(data, 0) != (kDescMagic | static_cast<uint64_t>(s))) return;
  uint64_t seq = read64(data, 8);
  Poller& poller = pollers_[agent][s];
  if (seq < poller.expected) return;
  poller.expected = seq + 1;
  descriptors_seen_++;

  // every earlier line of the stream that no later batch has taken yet
  Stream& stream = streams_[s];
  for (int pos = 0; pos < config_.ring_lines; pos++) {
    const auto& writers = stream.payload_writers[pos];
    if (writers.empty() || writers.back().seq > seq) continue;
    reads_open_++;
    env_.agents.read_at(agent, payload_line(s, pos), cycle,
                        [this, agent, s, seq, pos](uint64_t, const Line& seen, bool) {
                          reads_open_--;
                          check_line(agent, s, seq, payload_line(s, pos), seen, streams_[s].payload_writers[pos],
                                     "payload", pos);
                        });
  }
  for (int slot = 0; slot < config_.desc_slots; slot++) {
    const auto& writers = stream.desc_writers[slot];
    if (writers.empty() || writers.back().seq >= seq) continue;
    reads_open_++;
    env_.agents.read_at(agent, desc_line(s, slot), cycle,
                        [this, agent, s, seq, slot](uint64_t, const Line& seen, bool) {
                          reads_open_--;
                          check_line(agent, s, seq, desc_line(s, slot), seen, streams_[s].desc_writers[slot],
                                     "descriptor", slot);
                        });
  }
}

void Streams::check_line(int agent, int s, uint64_t seq, uint64_t line, const Line& seen,
                         const std::vector<Writer>& writers, const char* what, int pos) {
  lines_checked_++;

  auto data_of = [](const Writer& writer) -> const Line& {
    return writer.index < 0 ? writer.batch->descriptor : writer.batch->payload[writer.index];
  };
  int latest = -1;
  for (int k = 0; k < static_cast<int>(writers.size()); k++) {
    if (writers[k].seq <= seq) latest = k;
  }
  bool found_certain = false;
  for (int k = latest; k >= 0; k--) {
    if (data_of(writers[k]) == seen) return;
    if (writers[k].batch->certain) {
      found_certain = true;
      break;
    }
  }
  for (int k = latest + 1; k < static_cast<int>(writers.size()); k++) {
    if (data_of(writers[k]) == seen) return;
  }
  if (!found_certain) {
    Line initial;
    bool poison;
    env_.home.initial(line, initial, poison);
    if (initial == seen) return;
  }
  std::string which = "data of no batch";
  for (const auto& writer : writers) {
    if (data_of(writer) == seen) which = "data of batch " + std::to_string(writer.seq);
  }
  env_.log.error(env_.cycle(), "agent",
                 "agent %d saw descriptor %llu of stream %d (ID %d) but its %s line %d (0x%llx) holds %s; expected batch %llu or later",
                 agent, static_cast<unsigned long long>(seq), s, id_of(s), what, pos,
                 static_cast<unsigned long long>(line), which.c_str(),
                 static_cast<unsigned long long>(latest >= 0 ? writers[latest].seq : 0));
}

void Streams::on_reset(uint64_t) {
  env_.axi.clear_queued();
  for (auto& stream : streams_) stream.b_order.clear();
  for (auto& batch : batches_) {
    if (!batch.complete) batch.certain = false;
  }
}

RateTraffic::RateTraffic(Env& env, const RateConfig& config)
    : env_(env), config_(config), rng_(env.options().seed * 1000033 + 5) {
  env_.tickers.push_back([this](uint64_t) {
    while (lines_queued_ < config_.lines && env_.axi.queued_writes() < static_cast<size_t>(config_.backlog)) {
      int id = static_cast<int>(rng_.below(config_.ids)) * 4 + 2;
      int lines = rng_.range(config_.min_lines, config_.max_lines);
      lines = static_cast<int>(std::min<uint64_t>(lines, config_.lines - lines_queued_));
      env_.axi.write(env_.axi.make_lines(id, config_.base_line + next_line_, lines, 0, rng_));
      next_line_ += lines;
      lines_queued_ += lines;
    }
  });
  env_.axi.aw_hooks.push_back([this](uint64_t cycle, const WriteBurst& burst) {
    if (config_.snoop_percent <= 0) return;
    for (int i = 0; i <= burst.aw.len; i++) {
      if (!rng_.percent(config_.snoop_percent)) continue;
      snoops_++;
      int delay = rng_.range(0, env_.home.config().grant_latency + 20);
      env_.agents.read_at(4 + rng_.range(0, 3), line_of(burst.aw.addr) + i, cycle + delay);
    }
  });
}

}  // namespace tb
