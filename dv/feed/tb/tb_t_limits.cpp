#include <algorithm>
#include <map>

#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

namespace {

// bytes that a line carries in the given cycles at the input contract, FCS and gaps included
uint64_t contract_bytes(uint64_t cycles) { return cycles * kWireUnit / (wire_units(1) - wire_units(0)); }

struct Spread {
  uint64_t worst = 0;
  uint64_t sum = 0;
  uint64_t count = 0;

  void add(uint64_t value) {
    worst = std::max(worst, value);
    sum += value;
    count++;
  }
  double mean() const { return count ? static_cast<double>(sum) / static_cast<double>(count) : 0.0; }
};

uint64_t payload_bytes(const Env& env, const PacketPlan& plan) {
  uint64_t bytes = 0;
  for (uint64_t seq = plan.seq; seq < plan.end(); seq++) bytes += 2 + env.streams.length(plan.channel, seq);
  return bytes;
}

uint64_t drops(const Counters& counters) {
  uint64_t total = 0;
  for (int l = 0; l < kNumLines; l++) {
    for (int i : {kOvfCells, kOvfHold, kDrain}) total += counters[line_counter(l, i)];
  }
  return total;
}

// the exchange sends one packet of every channel per slot, in a new order each slot; each round
// loses a slot of one-message packets on both lines, sends a slot of short packets that opens
// all 32 gaps, then slots of packets of the largest size
class SlotExchange {
 public:
  SlotExchange(Env& env, int64_t lag, uint64_t rounds, int heavy_slots)
      : env_(env), rng_(env.rng.next()), lag_(lag), slots_(rounds * static_cast<uint64_t>(2 + heavy_slots)),
        per_round_(2 + heavy_slots) {
    for (int c = 0; c < kNumChannels; c++) next[c] = env.settings.channels[c].start;
    clock_ = (env.cycle() + 4) * kWireUnit;
  }

  bool done() const { return slot_ >= slots_ && env_.lines_idle(); }

  void step() {
    top_up();
    env_.step();
  }

  bool run(uint64_t limit) {
    uint64_t begin = env_.cycle();
    while (!done()) {
      if (env_.cycle() - begin >= limit) {
        env_.log.error(env_.cycle(), "exchange", "slot %llu of %llu after %llu cycles",
                       static_cast<unsigned long long>(slot_), static_cast<unsigned long long>(slots_),
                       static_cast<unsigned long long>(limit));
        return false;
      }
      step();
    }
    return true;
  }

  int open_messages = 1;
  std::array<uint64_t, kNumChannels> next{};
  std::vector<LostPacket> lost;
  // index into lost of the first loss of every round
  std::vector<size_t> rounds;
  uint64_t packets = 0;

 private:
  void top_up() {
    while (slot_ < slots_) {
      size_t queued = std::min(env_.lines[0].queued(), env_.lines[1].queued());
      bool behind = clock_ < (env_.cycle() + 64) * kWireUnit;
      if (queued >= 48 && !behind) break;
      if (queued >= 400) break;
      emit();
    }
  }

  void emit() {
    if (position_ == 0) {
      order_.clear();
      for (int c = 0; c < kNumChannels; c++) order_.push_back(c);
      for (int i = kNumChannels - 1; i > 0; i--) std::swap(order_[i], order_[rng_.below(static_cast<uint64_t>(i) + 1)]);
      if (slot_ % per_round_ == 0) rounds.push_back(lost.size());
    }
    int kind = static_cast<int>(slot_ % per_round_);
    PacketPlan plan;
    plan.channel = order_[position_];
    plan.seq = next[plan.channel];
    int want = kind == 0 ? 1 : kind == 1 ? open_messages : rng_.range(30, 60);
    plan.count = env_.streams.fit(plan.channel, plan.seq, want, max_payload(plan.ihl));
    next[plan.channel] += plan.count;
    if (kind == 0) {
      lost.push_back({plan.channel, plan.seq, plan.end()});
    } else {
      uint64_t delay[kNumLines] = {lag_ < 0 ? static_cast<uint64_t>(-lag_) : 0, lag_ > 0 ? static_cast<uint64_t>(lag_) : 0};
      for (int l = 0; l < kNumLines; l++) env_.send(l, plan, clock_ + delay[l] * kWireUnit);
      packets++;
    }
    size_t bytes = std::max<size_t>(62 + payload_bytes(env_, plan), 60);
    clock_ += wire_units(bytes);
    if (++position_ == kNumChannels) {
      position_ = 0;
      slot_++;
    }
  }

  Env& env_;
  Rng rng_;
  int64_t lag_;
  uint64_t slots_;
  uint64_t per_round_;
  uint64_t slot_ = 0;
  int position_ = 0;
  std::vector<int> order_;
  uint64_t clock_ = 0;
};

struct CutShape {
  bool tag;
  int ihl;
};

struct CutCase {
  int line;
  CutShape shape;
  size_t cut;
  bool filled;
  int expected;
  int tag;
};

// outcome of a frame cut to its first cut bytes, with the IPv4 header at h and UDP at u. The
// bytes cut from an IPv4 header are never all zero here, so its checksum fails.
int cut_outcome(size_t cut, size_t h, size_t u) {
  if (cut < h + 10) return kErrProto;
  if (cut < u) return kErrIpv4;
  return kErrLength;
}

}  // namespace

// one channel fills both lines at the input contract, line B a copy of line A delayed by 425
// cycles (seed 1) or none (seed 2), each line losing 0.1% of the packets
FEED_TEST(t_line_rate_one, 800000) {
  const int channel = 5;
  const int max_messages = 20;
  const int max_length = 60;
  int64_t skew = env.options().seed == 1 ? 425 : env.options().seed == 2 ? 0 : env.rng.range(0, 425);

  // settings of the skew table for 425 cycles: the window covers the skew and the 40 cycles it
  // allows from the filling copy's last beat to its decision, and the hold limit covers the
  // cells of every packet received in that time
  const uint64_t tolerated = 425 + 40;
  const uint64_t largest_cells = (max_messages * (2 + max_length) + 63) / 64;
  env.settings.skew_window = static_cast<uint16_t>(tolerated);
  env.settings.channels[channel].hold_limit =
      static_cast<uint16_t>((contract_bytes(tolerated) + 63) / 64 + largest_cells);
  env.streams.shapes[channel] = {20, max_length};
  env.start();
  env.enable(channel);
  env.checker.allow_gaps = false;
  env.accounting.model_lines_free = true;
  no_drops(env);

  TrafficConfig config;
  config.channels = {channel};
  config.packets = sized(env, 20000, 200000);
  config.min_messages = 1;
  config.max_messages = max_messages;
  config.loss_a = 0.1;
  config.loss_b = 0.1;
  config.skew = skew;
  Traffic traffic(env, config);
  uint64_t begin = env.cycle();
  traffic.run(config.packets * 60);
  uint64_t span = env.cycle() - begin;
  env.finish();
  all_delivered(env, traffic);

  // copies of every packet by line, and the header cycle of the record that ends at each N
  std::map<uint64_t, const SentFrame*> copies[kNumLines];
  for (const SentFrame& frame : env.frames) {
    const PacketPlan& plan = frame.plan;
    if (plan.channel != channel || plan.noise || plan.retx || !plan.data() || !frame.counted) continue;
    copies[frame.line][plan.seq] = &frame;
  }
  std::map<uint64_t, uint64_t> record_end;
  const auto& history = env.checker.history[channel];
  for (size_t i = 0; i < history.size(); i++) {
    if (history[i].type == fr::kRecordData) record_end[history[i].end()] = env.checker.history_cycles[channel][i];
  }

  // catch-up after a loss on one line: from the other line's filling copy to the record of the
  // last packet that the lossy line delivered ahead of it
  Spread catch_up;
  Spread fill;
  uint64_t most_held = 0;
  uint64_t most_cells = 0;
  for (int l = 0; l < kNumLines; l++) {
    const auto& own = copies[l];
    for (const auto& [seq, filling] : copies[1 - l]) {
      if (own.count(seq)) continue;
      const SentFrame* last = nullptr;
      uint64_t held = 0;
      uint64_t cells = 0;
      uint64_t expected = filling->plan.end();
      for (auto it = own.upper_bound(seq); it != own.end(); ++it) {
        if (it->first != expected || it->second->last_cycle > filling->last_cycle) break;
        last = it->second;
        held++;
        cells += (payload_bytes(env, last->plan) + 63) / 64;
        expected = last->plan.end();
      }
      if (!last) continue;
      auto filled = record_end.find(filling->plan.end());
      auto caught = record_end.find(last->plan.end());
      if (filled == record_end.end() || caught == record_end.end()) {
        env.log.error(env.cycle(), "test", "no data record ends at %llu or %llu",
                      static_cast<unsigned long long>(filling->plan.end()),
                      static_cast<unsigned long long>(last->plan.end()));
        continue;
      }
      catch_up.add(caught->second - filling->last_cycle);
      fill.add(filled->second - filling->last_cycle);
      most_held = std::max(most_held, held);
      most_cells = std::max(most_cells, cells);
    }
  }

  uint64_t frames = env.ledger.line[0][kFrames] + env.ledger.line[1][kFrames];
  note(env, "skew %lld, window %u, hold limit %u, %llu packets a line (%llu lost on A, %llu on B), %llu frames in %llu cycles, %llu gap records, %llu drops",
       static_cast<long long>(skew), env.settings.skew_window, env.settings.channels[channel].hold_limit,
       static_cast<unsigned long long>(config.packets), static_cast<unsigned long long>(traffic.lost_a),
       static_cast<unsigned long long>(traffic.lost_b), static_cast<unsigned long long>(frames),
       static_cast<unsigned long long>(span), static_cast<unsigned long long>(env.checker.gap_records),
       static_cast<unsigned long long>(drops(env.last_counters)));
  note(env, "%llu losses with packets held: catch-up from the filling copy's last beat to the header of the last held packet's record worst %llu, mean %.1f cycles; filling record's header worst %llu, mean %.1f cycles after its last beat; up to %llu packets and %llu cells held",
       static_cast<unsigned long long>(catch_up.count), static_cast<unsigned long long>(catch_up.worst),
       catch_up.mean(), static_cast<unsigned long long>(fill.worst), fill.mean(),
       static_cast<unsigned long long>(most_held), static_cast<unsigned long long>(most_cells));
}

// every channel loses the same slot on both lines, round after round, and its gap is reported
// within the bound; line B trails past the window, so that every window runs out. Seed 1 has
// retransmission off, seed 3 a hold limit that the packet opening each gap passes, and other
// seeds ask a silent server, whose timeouts then run out together too.
FEED_TEST(t_bounded_loss_all, 400000) {
  bool limited = env.options().seed == 3;
  bool retx = env.options().seed != 1 && !limited;
  int64_t lag = retx ? 500 : 1200;
  env.settings.skew_window = retx ? 300 : limited ? 4000 : 1000;
  env.settings.retx_timeout = 300;
  env.settings.retx_retries = 2;
  env.start();
  for (int c = 0; c < kNumChannels; c++) {
    if (limited) env.settings.channels[c].hold_limit = 2;
    env.enable(c, false, retx);
  }
  env.server.policy.silent = true;
  env.accounting.model_lines_free = true;
  env.accounting.model_unless_overflow = true;

  // packets of 8 messages take at least 3 cells, over the hold limit
  SlotExchange exchange(env, lag, sized(env, 32, 300), 2);
  exchange.open_messages = limited ? 8 : 1;
  exchange.run(40000000);
  env.finish();

  // past the hold limit the bound runs from the last beat of the packet that passed it
  const uint64_t arrival_depth = 8;
  const uint64_t bound = limited ? 48 * (14 + 4 * arrival_depth) : env.settings.gap_bound(retx);
  std::vector<GapTimes> times = gap_times(env, exchange.lost);
  Spread life;
  uint64_t over = 0;
  uint64_t merged = 0;
  for (const GapTimes& gap : times) {
    if (!gap.opened) {
      env.log.error(env.cycle(), "test", "no later packet of channel %d opened the gap at %llu", gap.channel,
                    static_cast<unsigned long long>(gap.seq));
      continue;
    }
    uint64_t reported = record_at(env, gap.channel, gap.seq, fr::kRecordGap);
    if (!reported) {
      // a drop just before the loss can be in the same gap record
      bool inside = false;
      for (const fr::Record& record : env.checker.history[gap.channel]) {
        inside = inside || (record.type == fr::kRecordGap && record.first_lost < gap.seq &&
                            record.first_lost + record.lost_count >= gap.end);
      }
      if (inside) {
        merged++;
      } else {
        env.log.error(env.cycle(), "test", "no gap record covers %llu of channel %d",
                      static_cast<unsigned long long>(gap.seq), gap.channel);
      }
      continue;
    }
    uint64_t cycles = reported > gap.open ? reported - gap.open : 0;
    life.add(cycles);
    if (cycles > bound) {
      if (over < 5)
        env.log.error(env.cycle(), "test", "gap at %llu of channel %d reported %llu cycles after it opened, bound %llu",
                      static_cast<unsigned long long>(gap.seq), gap.channel, static_cast<unsigned long long>(cycles),
                      static_cast<unsigned long long>(bound));
      over++;
    }
  }
  if (over) env.log.error(env.cycle(), "test", "%llu gaps over the bound", static_cast<unsigned long long>(over));

  // how close together each round's 32 gaps opened
  uint64_t spread = 0;
  for (size_t r = 0; r < exchange.rounds.size(); r++) {
    size_t from = exchange.rounds[r];
    size_t to = r + 1 < exchange.rounds.size() ? exchange.rounds[r + 1] : times.size();
    uint64_t first = UINT64_MAX;
    uint64_t last = 0;
    for (size_t i = from; i < to; i++) {
      if (!times[i].opened) continue;
      first = std::min(first, times[i].open);
      last = std::max(last, times[i].open);
    }
    if (last >= first) spread = std::max(spread, last - first);
  }

  // delivery goes on
  for (int c = 0; c < kNumChannels; c++) {
    if (env.checker.tracks[c].e != exchange.next[c])
      env.log.error(env.cycle(), "test", "channel %d records end at %llu, the exchange sent up to %llu", c,
                    static_cast<unsigned long long>(env.checker.tracks[c].e),
                    static_cast<unsigned long long>(exchange.next[c]));
  }
  const Counters& counters = env.last_counters;
  note(env, "%s, %zu rounds of 32 gaps opening within %llu cycles, %llu packets a line, %llu gap records, OVF_CELLS %llu and %llu, OVF_HOLD %llu and %llu, %llu SEQ_STALL cycles",
       retx ? "silent server" : limited ? "hold limit 2 cells" : "retransmission off", exchange.rounds.size(), static_cast<unsigned long long>(spread),
       static_cast<unsigned long long>(exchange.packets), static_cast<unsigned long long>(env.checker.gap_records),
       static_cast<unsigned long long>(counters[line_counter(0, kOvfCells)]),
       static_cast<unsigned long long>(counters[line_counter(1, kOvfCells)]),
       static_cast<unsigned long long>(counters[line_counter(0, kOvfHold)]),
       static_cast<unsigned long long>(counters[line_counter(1, kOvfHold)]),
       static_cast<unsigned long long>(counters[global_counter(kSeqStall)]));
  note(env, "gap life worst %llu, mean %.1f cycles over %llu gaps (%llu in an earlier gap record), bound %llu, %llu over it",
       static_cast<unsigned long long>(life.worst), life.mean(), static_cast<unsigned long long>(life.count),
       static_cast<unsigned long long>(merged), static_cast<unsigned long long>(bound),
       static_cast<unsigned long long>(over));
}

// frames cut inside their headers, one at a time among good traffic on either line, each
// counted in the class that the zero-filled bytes meet first
FEED_TEST(t_cut_headers, 600000) {
  env.start();
  std::vector<int> channels;
  for (int c = 0; c < 8; c++) {
    env.enable(c);
    channels.push_back(c);
  }
  env.checker.allow_gaps = false;
  env.accounting.model_lines_free = true;
  no_drops(env);

  std::vector<CutCase> cases;
  const CutShape shapes[] = {{false, 5}, {true, 5}, {false, 15}, {true, 9}};
  for (int line = 0; line < kNumLines; line++) {
    for (const CutShape& shape : shapes) {
      size_t h = shape.tag ? 18 : 14;
      size_t u = h + 4 * static_cast<size_t>(shape.ihl);
      size_t m = u + 8;
      std::vector<size_t> cuts = {12, 13, h, h + 6, h + 9, h + 10, h + 16, h + 20, u - 1, u, u + 4,
                                  m, m + 10, m + 19, m + 20, 64, 65};
      if (shape.tag) cuts.insert(cuts.end(), {16, 17});
      std::sort(cuts.begin(), cuts.end());
      cuts.erase(std::unique(cuts.begin(), cuts.end()), cuts.end());
      for (size_t cut : cuts) {
        if (cut > m + 20) continue;
        for (bool filled : {false, true}) {
          if (filled && cut >= 60) continue;
          cases.push_back({line, shape, cut, filled, cut_outcome(cut, h, u), -1});
        }
      }
    }
  }

  TrafficConfig config;
  config.channels = channels;
  config.packets = 2400;
  config.rate_percent = 70;
  config.loss_a = 0.1;
  config.loss_b = 0.1;
  config.skew = env.options().seed == 1 ? 90 : -60;
  config.shapes = true;
  Traffic traffic(env, config);

  const int errors[] = {kErrTuser, kErrLength, kErrIpv4, kErrProto, kErrFrag, kErrChannel, kErrSession};
  uint64_t counted[kNumLines][kLineCounters] = {};
  auto read_errors = [&](int line, uint64_t* now) {
    for (int i : errors)
      now[i] = env.apb_read(kRegCntLo + kCntStride * static_cast<uint32_t>(line_counter(line, i)));
  };
  for (int l = 0; l < kNumLines; l++) read_errors(l, counted[l]);

  size_t next = 0;
  int pending = -1;
  uint64_t send_at = env.cycle() + 400;
  uint64_t among = 0;
  uint64_t limit = env.cycle() + 500000;
  while (!traffic.done() || next < cases.size() || pending >= 0) {
    traffic.step();
    if (env.cycle() > limit) {
      env.log.error(env.cycle(), "test", "%zu of %zu cut frames sent when the time ran out", next, cases.size());
      break;
    }
    if (pending >= 0) {
      CutCase& sent = cases[static_cast<size_t>(pending)];
      const SentFrame& frame = env.frames[static_cast<size_t>(sent.tag)];
      if (!frame.done || env.cycle() < frame.last_cycle + 32) continue;
      uint64_t now[kLineCounters] = {};
      read_errors(sent.line, now);
      for (int i : errors) {
        uint64_t step = (now[i] - counted[sent.line][i]) & 0xffffffffull;
        uint64_t want = i == sent.expected ? 1 : 0;
        if (step != want)
          env.log.error(env.cycle(), "test", "line %c, %s IHL %d cut to %zu bytes%s: %s went up by %llu, expected %s",
                        "AB"[sent.line], sent.shape.tag ? "tagged" : "untagged", sent.shape.ihl, sent.cut,
                        sent.filled ? " and zero-filled to 60" : "", outcome_name(i), static_cast<unsigned long long>(step),
                        outcome_name(sent.expected));
        counted[sent.line][i] = now[i];
      }
      pending = -1;
      send_at = env.cycle() + 150 + env.rng.below(100);
    } else if (next < cases.size() && env.cycle() >= send_at) {
      CutCase& item = cases[next];
      PacketPlan plan;
      plan.channel = channels[next % channels.size()];
      plan.seq = traffic.next[plan.channel];
      plan.count = 3;
      if (item.shape.tag) plan.vlan = static_cast<uint16_t>(0x100 + next);
      plan.ihl = static_cast<uint8_t>(item.shape.ihl);
      plan.cut = item.cut;
      plan.cut_fill = item.filled ? 60 : 0;
      // the answer queue puts the frame next on its line, between two frames of the traffic
      item.tag = env.send(item.line, plan, env.cycle() * kWireUnit, true);
      among += !traffic.done();
      if (env.frames[static_cast<size_t>(item.tag)].header.outcome != item.expected)
        env.log.error(env.cycle(), "test", "the frame library finds %s in a frame cut to %zu bytes, expected %s",
                      outcome_name(env.frames[static_cast<size_t>(item.tag)].header.outcome), item.cut,
                      outcome_name(item.expected));
      pending = static_cast<int>(next++);
    }
  }
  env.finish();
  all_delivered(env, traffic);

  uint64_t classes[kLineCounters] = {};
  for (const CutCase& item : cases) {
    if (item.tag < 0) continue;
    classes[item.expected]++;
    const SentFrame& frame = env.frames[static_cast<size_t>(item.tag)];
    if (frame.model_frame < 0) {
      env.log.error(env.cycle(), "test", "a cut frame was not counted after resynchronisation");
      continue;
    }
    int model = static_cast<int>(env.model.result(frame.model_frame).outcome);
    if (model != item.expected)
      env.log.error(env.cycle(), "test", "the reference model counts a frame cut to %zu bytes as %s, expected %s",
                    item.cut, model < kLineCounters ? outcome_name(model) : "held", outcome_name(item.expected));
  }
  note(env, "%zu cut frames on both lines, %llu among %llu packets of traffic: %llu ERR_PROTO, %llu ERR_IPV4, %llu ERR_LENGTH",
       cases.size(), static_cast<unsigned long long>(among), static_cast<unsigned long long>(traffic.generated),
       static_cast<unsigned long long>(classes[kErrProto]), static_cast<unsigned long long>(classes[kErrIpv4]),
       static_cast<unsigned long long>(classes[kErrLength]));
}

}  // namespace feedtb
