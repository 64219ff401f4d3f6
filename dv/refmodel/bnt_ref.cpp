#include "bnt_ref.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <ostream>
#include <sstream>

namespace bnt_ref {

namespace {

struct Beat {
  uint64_t laddr;
  Mask lanes;
};

bool has(Mask m, unsigned j) { return (m >> j) & 1; }

Mask lane_range(unsigned lo, unsigned hi) {
  Mask upper = hi >= 63 ? kFullMask : (uint64_t{1} << (hi + 1)) - 1;
  return upper & ~((uint64_t{1} << lo) - 1);
}

std::string hex(uint64_t v) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, v);
  return text;
}

std::string mask_hex(Mask m) {
  char text[24];
  std::snprintf(text, sizeof text, "%016" PRIx64, m);
  return text;
}

bool same_bytes(const Line& a, const Line& b, Mask m) {
  for (unsigned j = 0; j < kLineBytes; j++)
    if (has(m, j) && a[j] != b[j]) return false;
  return true;
}

// first differing bytes of two lines over mask m, or "" when equal
std::string byte_diff(const Line& expected, const Line& seen, Mask m, const char* what = "byte") {
  std::string out;
  unsigned count = 0;
  for (unsigned j = 0; j < kLineBytes; j++) {
    if (!has(m, j) || expected[j] == seen[j]) continue;
    if (count < 4) {
      char text[64];
      std::snprintf(text, sizeof text, "%s%s %u expected %02x seen %02x", out.empty() ? "" : ", ", what, j,
                    expected[j], seen[j]);
      out += text;
    }
    count++;
  }
  if (count > 4) out += " (" + std::to_string(count) + " bytes differ)";
  return out;
}

const char* resp_name(uint8_t resp) {
  switch (resp) {
    case kRespOkay: return "OKAY";
    case kRespSlverr: return "SLVERR";
    case 1: return "EXOKAY";
    default: return "DECERR";
  }
}

std::string addr_text(const Addr& a) {
  char text[96];
  std::snprintf(text, sizeof text, "ID %u addr 0x%" PRIx64 " len %u size %u burst %u", a.id, a.addr, a.len, a.size,
                a.burst);
  return text;
}

// AXI beat addresses and byte lanes; a 64-byte bus puts lane j on byte j of the line
std::vector<Beat> beats_of(const Addr& a) {
  std::vector<Beat> beats;
  const uint64_t bytes = uint64_t{1} << a.size;
  const uint64_t count = uint64_t{a.len} + 1;
  const uint64_t aligned = a.addr & ~(bytes - 1);
  const uint64_t wrap_bytes = bytes * count;
  const uint64_t lower = a.addr / wrap_bytes * wrap_bytes;
  for (uint64_t i = 0; i < count; i++) {
    uint64_t addr = a.addr;
    if (a.burst != kBurstFixed && i > 0) {
      addr = aligned + i * bytes;
      if (a.burst == kBurstWrap && addr >= lower + wrap_bytes) addr -= wrap_bytes;
    }
    const uint64_t container = addr & ~(bytes - 1);
    const unsigned lo = static_cast<unsigned>(addr & 63);
    const unsigned hi = static_cast<unsigned>((container & 63) + bytes - 1);
    beats.push_back({addr >> 6, lane_range(lo, hi)});
  }
  return beats;
}

std::string addr_error(const Addr& a) {
  if (a.size > 6) return "size above the 64-byte bus";
  if (a.burst == 3) return "reserved burst type";
  if (a.burst == kBurstWrap) {
    if (a.len != 1 && a.len != 3 && a.len != 7 && a.len != 15) return "WRAP length not 2, 4, 8 or 16";
    if (a.addr & ((uint64_t{1} << a.size) - 1)) return "WRAP start not aligned to size";
  }
  if (a.burst == kBurstFixed && a.len > 15) return "FIXED longer than 16 beats";
  return "";
}

}  // namespace

const char* check_name(Check c) {
  static const char* const names[kNumChecks] = {
      "axi_use", "wd_match", "wd_twice", "wd_outside", "wd_order", "wd_poison",    "wd_stash", "b_resp",
      "r_data",  "rd_order", "home_state", "mem_final", "poison_final", "lost"};
  return names[static_cast<unsigned>(c)];
}

Model::Model() = default;

void Model::set_cycle(uint64_t cycle) { cycle_ = cycle; }

bool Model::fail(Check c, const std::string& what) {
  stats_.checked[static_cast<unsigned>(c)]++;
  stats_.failed[static_cast<unsigned>(c)]++;
  error_count_++;
  std::string text = "cycle " + std::to_string(cycle_) + ": " + check_name(c) + ": " + what;
  if (errors_.size() < 1000) errors_.push_back(text);
  if (on_error) on_error(text);
  return false;
}

bool Model::pass(Check c) {
  stats_.checked[static_cast<unsigned>(c)]++;
  return true;
}

bool Model::in_reset_check(const char* what) {
  if (!in_reset_) return true;
  return fail(Check::axi_use, std::string(what) + " accepted while the bridge is in reset");
}

// configuration

// A setting changed by APB applies to bursts whose AW comes later, and either setting may apply
// to lines being split during the change; the split is not seen at the ports, so every line
// not yet posted may take either one.
void Model::config_changing() {
  if (config_cycle_ == cycle_) return;
  cycle_config_ = config_;
  config_cycle_ = cycle_;
}

void Model::config_changed() {
  for (const auto& [laddr, rec] : lines_)
    for (int index : rec.open) {
      Seg& s = segs_[index];
      const std::optional<uint8_t> target = resolve(config_, s.laddr, bursts_[s.burst].a.user);
      if (std::find(s.targets.begin(), s.targets.end(), target) == s.targets.end()) s.targets.push_back(target);
    }
}

void Model::set_stash_enable(bool en) {
  config_changing();
  config_.stash_en = en;
  ctrl_reg_ = (ctrl_reg_ & ~1u) | (en ? 1u : 0u);
  config_changed();
}

void Model::set_window(unsigned index, const Window& window) {
  if (index >= kNumWindows) return;
  config_changing();
  config_.windows[index] = window;
  const uint64_t base = window.base << 6;
  const uint64_t limit = window.limit << 6;
  win_regs_[index] = {static_cast<uint32_t>(base), static_cast<uint32_t>(base >> 32), static_cast<uint32_t>(limit),
                      static_cast<uint32_t>(limit >> 32),
                      (window.en ? 1u : 0u) | (static_cast<uint32_t>(window.core & 63) << 8)};
  config_changed();
}

void Model::apb_write(uint16_t offset, uint32_t data, uint8_t strobe) {
  uint32_t keep = 0;
  for (unsigned k = 0; k < 4; k++)
    if ((strobe >> k) & 1) keep |= 0xFFu << (8 * k);
  auto merge = [&](uint32_t old) { return (old & ~keep) | (data & keep); };

  offset &= ~uint16_t{3};
  if (offset == 0x010) {
    config_changing();
    ctrl_reg_ = merge(ctrl_reg_) & 1u;
    config_.stash_en = ctrl_reg_ & 1u;
    config_changed();
    return;
  }
  if (offset < 0x100 || offset >= 0x100 + 32 * kNumWindows) return;
  const unsigned index = (offset - 0x100) / 32;
  const unsigned reg = ((offset - 0x100) % 32) / 4;
  if (reg >= 5) return;
  config_changing();
  auto& regs = win_regs_[index];
  regs[reg] = merge(regs[reg]);
  Window& window = config_.windows[index];
  window.base = ((uint64_t{regs[1]} << 32) | (regs[0] & ~0x3Fu)) >> 6;
  window.limit = ((uint64_t{regs[3]} << 32) | (regs[2] & ~0x3Fu)) >> 6;
  window.en = regs[4] & 1u;
  window.core = (regs[4] >> 8) & 63u;
  config_changed();
}

// CTRL.STASH_EN gates both AWUSER[0] and the windows (Benitoite-IOCB interface, AWUSER and WUSER)
std::optional<uint8_t> Model::resolve(const Config& config, uint64_t laddr, uint8_t awuser) const {
  if (!config.stash_en) return std::nullopt;
  if ((awuser >> kUserStash) & 1) return static_cast<uint8_t>((awuser >> kUserCoreLsb) & 63);
  for (const Window& window : config.windows)
    if (window.en && window.base <= laddr && laddr <= window.limit) return window.core;
  return std::nullopt;
}

std::optional<uint8_t> Model::stash_target(uint64_t laddr, uint8_t awuser) const {
  return resolve(config_, laddr, awuser);
}

void Model::set_initial_memory(std::function<HomeLine(uint64_t)> initial) { initial_ = std::move(initial); }

// lines and the home's memory mirror

Model::LineRec& Model::line_rec(uint64_t laddr) {
  auto it = lines_.find(laddr);
  if (it != lines_.end()) return it->second;
  LineRec& rec = lines_[laddr];
  State first;
  if (initial_) {
    HomeLine line = initial_(laddr);
    first.data = line.data;
    first.known = kFullMask;
    first.poison = line.poison;
    first.poison_known = true;
  }
  rec.states.push_back(first);
  return rec;
}

const Model::LineRec* Model::find_line(uint64_t laddr) const {
  auto it = lines_.find(laddr);
  return it == lines_.end() ? nullptr : &it->second;
}

// A byte still unknown has not been written since the start, so its value in the report is also
// its value in every earlier version of the line.
bool Model::backfill(LineRec& rec, uint64_t laddr, const HomeLine& now, const char* where) {
  State& last = rec.states.back();
  const bool data_diff = !same_bytes(last.data, now.data, last.known);
  const bool poison_diff = last.poison_known && last.poison != now.poison;
  const std::string diff = data_diff ? byte_diff(last.data, now.data, last.known) : "";
  for (unsigned j = 0; j < kLineBytes; j++) {
    if (has(last.known, j)) continue;
    for (State& state : rec.states) {
      if (has(state.known, j)) continue;
      state.data[j] = now.data[j];
      state.known |= uint64_t{1} << j;
    }
  }
  if (!last.poison_known)
    for (State& state : rec.states) {
      if (state.poison_known) continue;
      state.poison = now.poison;
      state.poison_known = true;
    }
  if (diff.empty() && !poison_diff) return pass(Check::home_state);
  std::string what = std::string("home line ") + hex(laddr) + " at " + where + " differs from the writes seen so far: ";
  if (!diff.empty()) what += diff;
  if (poison_diff) what += std::string(diff.empty() ? "" : "; ") + "poison expected " + (last.poison ? "1" : "0") +
                           " seen " + (now.poison ? "1" : "0");
  return fail(Check::home_state, what);
}

// home rule: a whole line replaces data and poison; byte enables merge, and poison clear keeps
// the stored poison (Benitoite-IOCB interface, Errors)
void Model::apply(LineRec& rec, const Line& data, Mask be, bool full, bool poison, int seg) {
  State next = rec.states.back();
  next.seq = ++seq_;
  next.cycle = cycle_;
  next.seg = seg;
  if (full) be = kFullMask;
  for (unsigned j = 0; j < kLineBytes; j++)
    if (has(be, j)) next.data[j] = data[j];
  next.known |= be;
  if (full || poison) {
    next.poison = poison;
    next.poison_known = true;
  }
  rec.states.push_back(next);
}

std::string Model::seg_name(int index) const {
  const Seg& s = segs_[index];
  const Burst& b = bursts_[s.burst];
  unsigned nth = 0;
  while (b.segs[nth] != index) nth++;
  return "line " + hex(s.laddr) + " (ID " + std::to_string(s.id) + ", burst at " + hex(b.a.addr) + ", segment " +
         std::to_string(nth) + (s.relaxed ? ", relaxed" : "") + ")";
}

// 2: exact, 1: data of the written bytes right but bytes outside the strobes touched, 0: no match
int Model::match_level(const Seg& s, const WdMsg& msg, const State& old) const {
  if (s.beats_seen < s.beats) return 0;
  const bool full = msg.op == WdOp::wr_stash || msg.be == kFullMask;
  if (!full && (s.strb & ~msg.be)) return 0;
  for (unsigned j = 0; j < kLineBytes; j++)
    if (has(s.strb, j) && msg.data[j] != s.data[j]) return 0;
  if (!full) return (msg.be & ~s.strb) ? 1 : 2;
  for (unsigned j = 0; j < kLineBytes; j++)
    if (!has(s.strb, j) && has(old.known, j) && msg.data[j] != old.data[j]) return 1;
  return 2;
}

std::string Model::match_error(const Seg& s, const WdMsg& msg, const State& old) const {
  const bool full = msg.op == WdOp::wr_stash || msg.be == kFullMask;
  if (s.beats_seen < s.beats)
    return "posted after " + std::to_string(s.beats_seen) + " of its " + std::to_string(s.beats) + " W beats";
  if (!full && (s.strb & ~msg.be))
    return "byte enables " + mask_hex(msg.be) + " drop written bytes, strobes " + mask_hex(s.strb);
  std::string out = byte_diff(s.data, msg.data, s.strb);
  if (!full && (msg.be & ~s.strb))
    out += std::string(out.empty() ? "" : "; ") + "byte enables " + mask_hex(msg.be) + " wider than strobes " +
           mask_hex(s.strb);
  if (full) {
    const std::string outside = byte_diff(old.data, msg.data, ~s.strb & old.known, "old byte");
    if (!outside.empty()) out += std::string(out.empty() ? "" : "; ") + "outside the strobes " + outside;
  }
  return out;
}

// axi writes

bool Model::aw(const Addr& a) {
  stats_.aw++;
  bool ok = in_reset_check("AW");
  const std::string bad = addr_error(a);
  if (!bad.empty()) {
    fail(Check::axi_use, "AW " + addr_text(a) + ": " + bad);
    return false;
  }

  const int index = static_cast<int>(bursts_.size());
  bursts_.emplace_back();
  Burst& burst = bursts_.back();
  burst.a = a;
  burst.aw_seq = ++seq_;
  int current = -1;
  for (const Beat& beat : beats_of(a)) {
    if (current < 0 || segs_[current].laddr != beat.laddr) {
      current = static_cast<int>(segs_.size());
      segs_.emplace_back();
      Seg& s = segs_.back();
      s.id = a.id;
      s.burst = index;
      s.laddr = beat.laddr;
      s.relaxed = (a.user >> kUserRelaxed) & 1;
      s.targets.push_back(resolve(config_, beat.laddr, a.user));
      if (config_cycle_ == cycle_) {
        const std::optional<uint8_t> before = resolve(cycle_config_, beat.laddr, a.user);
        if (before != s.targets.front()) s.targets.push_back(before);
      }
      s.aw_seq = burst.aw_seq;
      burst.segs.push_back(current);
      chain_[a.id].push_back(current);
      line_rec(beat.laddr).open.push_back(current);
      stats_.segments++;
    }
    segs_[current].beats++;
    burst.beat_seg.push_back({current, beat.lanes});
  }
  w_queue_.push_back(index);
  b_queue_[a.id].push_back(index);

  // an AR of the same ID in this cycle waits for this burst
  for (int read : r_queue_) {
    RBurst& rb = rbursts_[read];
    if (rb.a.id != a.id || rb.ar_cycle != cycle_) continue;
    for (RSeg& rs : rb.segs)
      for (int seg : bursts_[index].segs)
        if (segs_[seg].laddr == rs.laddr) rs.must_see.push_back(seg);
  }

  while (!w_early_.empty() && !w_queue_.empty()) {
    WBeat beat = w_early_.front();
    w_early_.pop_front();
    take_beat(beat);
  }
  return ok;
}

void Model::take_beat(const WBeat& beat) {
  Burst& burst = bursts_[w_queue_.front()];
  const auto [index, lanes] = burst.beat_seg[burst.beats_seen];
  const bool last = burst.beats_seen + 1 == burst.beat_seg.size();
  if (beat.last != last)
    fail(Check::axi_use, "W beat " + std::to_string(burst.beats_seen) + " of AW " + addr_text(burst.a) + " has WLAST " +
                             (beat.last ? "1" : "0") + ", expected " + (last ? "1" : "0"));
  if (beat.strb & ~lanes)
    fail(Check::axi_use, "W beat " + std::to_string(burst.beats_seen) + " of AW " + addr_text(burst.a) +
                             " strobes " + mask_hex(beat.strb) + " outside its lanes " + mask_hex(lanes));

  Seg& s = segs_[index];
  const Mask written = beat.strb & lanes;
  for (unsigned j = 0; j < kLineBytes; j++)
    if (has(written, j)) s.data[j] = beat.data[j];
  s.strb |= written;
  s.wpoison |= beat.poison;
  s.beats_seen++;
  burst.poison |= beat.poison;
  burst.beats_seen++;
  if (burst.beats_seen == burst.beat_seg.size()) w_queue_.pop_front();
}

bool Model::w(const WBeat& beat) {
  stats_.w++;
  bool ok = in_reset_check("W beat");
  if (w_queue_.empty()) {
    w_early_.push_back(beat);
    return ok;
  }
  const uint64_t before = error_count_;
  take_beat(beat);
  return ok && error_count_ == before;
}

bool Model::b(uint8_t id, uint8_t resp) {
  stats_.b++;
  in_reset_check("B");
  auto& queue = b_queue_[id];
  if (queue.empty()) return fail(Check::b_resp, "B for ID " + std::to_string(id) + " with no write burst waiting");
  Burst& burst = bursts_[queue.front()];
  queue.pop_front();
  burst.answered = true;

  const std::string head = "B for AW " + addr_text(burst.a) + ": ";
  if (burst.beats_seen < burst.beat_seg.size())
    return fail(Check::b_resp, head + "sent after " + std::to_string(burst.beats_seen) + " of " +
                                   std::to_string(burst.beat_seg.size()) + " W beats");
  for (int index : burst.segs) {
    if (!segs_[index].posted)
      return fail(Check::b_resp, head + "sent before " + seg_name(index) + " was posted at the home");
    if (segs_[index].post_cycle >= cycle_)
      return fail(Check::b_resp, head + "sent in the cycle " + seg_name(index) + " was posted, expected later");
  }
  const uint8_t expected = burst.poison ? kRespSlverr : kRespOkay;
  if (resp != expected)
    return fail(Check::b_resp, head + "BRESP expected " + resp_name(expected) + " seen " + resp_name(resp));
  return pass(Check::b_resp);
}

// host port writes

bool Model::hp_write(const WdMsg& msg, const HomeLine& before) { return write(msg, &before); }

bool Model::hp_write(const WdMsg& msg) { return write(msg, nullptr); }

bool Model::write(const WdMsg& msg, const HomeLine* before) {
  const uint64_t errors_before = error_count_;
  in_reset_check("write-data message");
  LineRec& rec = line_rec(msg.laddr);
  if (before) backfill(rec, msg.laddr, *before, "write-data handshake");
  const State old = rec.states.back();
  const bool full = msg.op == WdOp::wr_stash || msg.be == kFullMask;
  const std::string head = std::string(msg.op == WdOp::wr_stash ? "WR_STASH" : "WB") + " tag " +
                           std::to_string(msg.tag) + " line " + hex(msg.laddr) + ": ";

  // pick the segment: exact match first, then the oldest on this line, then in chain order
  int chosen = -1;
  int best = -1;
  for (int index : rec.open) {
    const Seg& s = segs_[index];
    const int level = match_level(s, msg, old);
    if (level == 0) continue;
    const bool first_on_line = index == rec.open.front();
    const auto& chain = chain_[s.id];
    const bool order_ok = s.relaxed || chain.front() == index;
    const int score = level * 4 + (first_on_line ? 2 : 0) + (order_ok ? 1 : 0);
    if (score > best) {
      best = score;
      chosen = index;
    }
  }

  // a message that matches nothing is charged to the oldest complete segment of the line, so
  // one bad message does not also show up as a late B and a lost line
  bool matched = chosen >= 0;
  if (!matched) {
    for (const Writer& writer : rec.writers) {
      if (writer.seg >= 0 && match_level(segs_[writer.seg], msg, old) > 0) {
        fail(Check::wd_twice, head + "repeats " + seg_name(writer.seg) + ", already posted");
        apply(rec, msg.data, msg.be, full, msg.poison, -1);
        return false;
      }
    }
    for (int index : rec.open)
      if (segs_[index].beats_seen == segs_[index].beats) {
        chosen = index;
        break;
      }
    if (chosen < 0) {
      if (rec.open.empty())
        fail(Check::wd_match, head + "no write to this line is outstanding");
      else
        fail(Check::wd_match, head + "posted before the W data of " + seg_name(rec.open.front()) + " is complete");
      apply(rec, msg.data, msg.be, full, msg.poison, -1);
      return false;
    }
    fail(Check::wd_match, head + "matches no outstanding segment; against " + seg_name(chosen) + ": " +
                              match_error(segs_[chosen], msg, old));
  }

  Seg& s = segs_[chosen];
  const std::string name = seg_name(chosen);
  if (matched) pass(Check::wd_match);

  // bytes outside the strobes
  if (matched && best / 4 == 1)
    fail(Check::wd_outside, head + name + ": " + match_error(s, msg, old));
  else if (matched)
    pass(Check::wd_outside);

  // visibility order; writes to one line follow allocation order on every ID
  // (Benitoite-IOCB interface, Ordering and invariants, Where requests meet)
  auto& chain = chain_[s.id];
  bool order_ok = true;
  if (rec.open.front() != chosen)
    order_ok = fail(Check::wd_order, head + name + " posted before the earlier write " + seg_name(rec.open.front()) +
                                         " to the same line");
  if (order_ok && !s.relaxed && chain.front() != chosen)
    order_ok = fail(Check::wd_order, head + "strict " + name + " posted before the earlier " +
                                         seg_name(chain.front()) + " of its ID");
  if (order_ok) pass(Check::wd_order);

  // poison: a merged line carries the GRANT_D poison, which is the stored poison because the
  // bridge holds the line from its grant to this write
  const bool merged = full && s.strb != kFullMask;
  bool poison_known = true;
  bool expected_poison = s.wpoison;
  if (merged && !s.wpoison) {
    poison_known = old.poison_known;
    expected_poison = old.poison;
  }
  if (poison_known && msg.poison != expected_poison)
    fail(Check::wd_poison, head + name + ": poison expected " + (expected_poison ? "1" : "0") + " seen " +
                               (msg.poison ? "1" : "0") + (merged ? " (line merged with old data)" : ""));
  else
    pass(Check::wd_poison);

  // stash (Benitoite-IOCB interface, AWUSER and WUSER)
  const bool poisoned = poison_known ? expected_poison : msg.poison;
  bool may_stash = false, may_not = false;
  std::string cores;
  for (const std::optional<uint8_t>& target : s.targets) {
    if (!target) {
      may_not = true;
      continue;
    }
    may_stash = true;
    cores += (cores.empty() ? "" : " or ") + std::to_string(*target);
  }
  if (msg.op == WdOp::wr_stash) {
    stats_.stashed++;
    if (!may_stash)
      fail(Check::wd_stash, head + name + " has no stash target");
    else if (poisoned)
      fail(Check::wd_stash, head + name + " is poisoned and must not be stashed");
    else if (std::find(s.targets.begin(), s.targets.end(), std::optional<uint8_t>(msg.core)) == s.targets.end())
      fail(Check::wd_stash, head + name + ": core expected " + cores + " seen " + std::to_string(msg.core));
    else if (msg.be != kFullMask)
      fail(Check::wd_stash, head + "byte enables " + mask_hex(msg.be) + ", expected all ones");
    else
      pass(Check::wd_stash);
  } else if (!may_not && full && !poisoned) {
    fail(Check::wd_stash, head + name + " is a whole clean line with stash target core " + cores +
                              ", expected WR_STASH");
  } else {
    pass(Check::wd_stash);
  }

  // post
  s.posted = true;
  s.post_seq = ++seq_;
  s.post_cycle = cycle_;
  rec.open.erase(std::find(rec.open.begin(), rec.open.end(), chosen));
  chain.erase(std::find(chain.begin(), chain.end(), chosen));
  stats_.posted++;
  Writer writer;
  writer.seg = chosen;
  writer.id = s.id;
  writer.start = s.aw_seq;
  writer.end = s.post_seq;
  writer.be = s.strb;
  writer.data = s.data;
  rec.writers.push_back(writer);
  apply(rec, msg.data, msg.be, full, msg.poison, chosen);
  s.state = rec.states.size() - 1;
  return error_count_ == errors_before;
}

bool Model::external_write(uint64_t laddr, const Line& data, Mask be, bool poison) {
  stats_.ext_writes++;
  LineRec& rec = line_rec(laddr);
  Writer writer;
  writer.start = writer.end = ++seq_;
  writer.be = be;
  writer.data = data;
  rec.writers.push_back(writer);
  apply(rec, data, be, be == kFullMask, poison, -1);
  return true;
}

bool Model::home_state(uint64_t laddr, const HomeLine& now) {
  return backfill(line_rec(laddr), laddr, now, "reported state");
}

// The bridge holds a read line behind the same-ID writes accepted before its AR, so some read
// waiting on this line must have all of those writes posted.
bool Model::home_read(uint64_t laddr, const HomeLine& now) {
  const uint64_t errors_before = error_count_;
  in_reset_check("read data");
  backfill(line_rec(laddr), laddr, now, "read answer");
  bool waiting = false;
  int blocker = -1;
  for (int index : r_queue_) {
    for (const RSeg& rs : rbursts_[index].segs) {
      if (rs.laddr != laddr || rs.beats_seen == rs.beats) continue;
      int open = -1;
      for (int must : rs.must_see)
        if (!segs_[must].posted && !segs_[must].lost) open = must;
      if (open < 0) waiting = true;
      else if (blocker < 0) blocker = open;
    }
  }
  if (waiting) pass(Check::rd_order);
  else if (blocker >= 0)
    fail(Check::rd_order, "home answered a read of line " + hex(laddr) + " before the same-ID write " +
                              seg_name(blocker) + " that the read follows was posted");
  else
    fail(Check::rd_order, "home answered a read of line " + hex(laddr) + " that no AXI read is waiting for");
  return error_count_ == errors_before;
}

// axi reads

bool Model::ar(const Addr& a) {
  stats_.ar++;
  bool ok = in_reset_check("AR");
  const std::string bad = addr_error(a);
  if (!bad.empty()) {
    fail(Check::axi_use, "AR " + addr_text(a) + ": " + bad);
    return false;
  }
  const int index = static_cast<int>(rbursts_.size());
  rbursts_.emplace_back();
  RBurst& read = rbursts_.back();
  read.a = a;
  read.ar_cycle = cycle_;
  read.ar_seq = ++seq_;
  for (const Beat& beat : beats_of(a)) {
    if (read.segs.empty() || read.segs.back().laddr != beat.laddr) {
      RSeg rs;
      rs.laddr = beat.laddr;
      const LineRec& rec = line_rec(beat.laddr);
      for (const Writer& writer : rec.writers)
        if (writer.seg >= 0 && writer.id == a.id) rs.must_see.push_back(writer.seg);
      for (int open : rec.open)
        if (segs_[open].id == a.id) rs.must_see.push_back(open);
      read.segs.push_back(rs);
    }
    read.segs.back().beats++;
    read.beat_seg.push_back(static_cast<int>(read.segs.size()) - 1);
  }
  r_queue_.push_back(index);
  return ok;
}

// A read line may return any version of the line from the last one it must see up to now, or a
// whole line still waiting in the bridge. Every beat carries the whole line, and every beat of
// one line read comes from one version (Benitoite-IOCB interface, Reads and R).
bool Model::r(const RBeat& beat) {
  stats_.r++;
  const uint64_t errors_before = error_count_;
  in_reset_check("R beat");

  auto pick = r_queue_.end();
  for (auto it = r_queue_.begin(); it != r_queue_.end(); ++it)
    if (rbursts_[*it].a.id == beat.id) {
      pick = it;
      break;
    }
  if (pick == r_queue_.end())
    return fail(Check::r_data, "R beat for ID " + std::to_string(beat.id) + " with no read waiting");
  if (pick != r_queue_.begin())
    fail(Check::r_data, "R beat for ID " + std::to_string(beat.id) + " ahead of the older read " +
                            addr_text(rbursts_[r_queue_.front()].a));

  RBurst& read = rbursts_[*pick];
  const unsigned nth = read.beats_seen++;
  RSeg& rs = read.segs[read.beat_seg[nth]];
  rs.beats_seen++;
  const std::string head = "R beat " + std::to_string(nth) + " of AR " + addr_text(read.a) + " (line " +
                           hex(rs.laddr) + "): ";
  const bool last = read.beats_seen == read.beat_seg.size();
  if (beat.last != last)
    fail(Check::r_data, head + "RLAST expected " + (last ? "1" : "0") + " seen " + (beat.last ? "1" : "0"));
  if (last) r_queue_.erase(pick);
  if (beat.resp != kRespOkay && beat.resp != kRespSlverr)
    return fail(Check::r_data, head + "RRESP " + resp_name(beat.resp) + " is never sent");

  // versions the beat may come from
  struct Version {
    int64_t key;
    int seg;
    const State* state;
    Line data;
    Mask known;
    bool poison, poison_known;
  };
  std::vector<Version> versions;
  const LineRec& rec = line_rec(rs.laddr);
  const State& latest = rec.states.back();
  int must_open = -1;
  for (int must : rs.must_see)
    if (!segs_[must].posted && !segs_[must].lost) must_open = std::max(must_open, must);
  if (must_open < 0) {
    size_t lo = 0;
    for (size_t i = 0; i < rec.states.size(); i++)
      if (rec.states[i].cycle < read.ar_cycle) lo = i;
    for (int must : rs.must_see)
      if (segs_[must].posted) lo = std::max(lo, segs_[must].state);
    for (size_t i = lo; i < rec.states.size(); i++) {
      const State& state = rec.states[i];
      versions.push_back({static_cast<int64_t>(state.seq), state.seg, &state, state.data, state.known, state.poison,
                          state.poison_known});
    }
  }
  for (int open : rec.open) {
    const Seg& s = segs_[open];
    if (s.beats_seen < s.beats) continue;
    if (must_open >= 0 && s.id == read.a.id && open < must_open) continue;
    Version v{-1 - open, open, nullptr, latest.data, latest.known | s.strb, false, false};
    for (unsigned j = 0; j < kLineBytes; j++)
      if (has(s.strb, j)) v.data[j] = s.data[j];
    v.poison = s.wpoison || (s.strb != kFullMask && latest.poison);
    v.poison_known = s.wpoison || s.strb == kFullMask || latest.poison_known;
    versions.push_back(v);
  }

  auto same = [&](const Version& v, int64_t key) { return v.key == key || (v.seg >= 0 && key == -1 - v.seg); };
  std::vector<int64_t> keep;
  Mask unknown = kFullMask;
  for (const Version& v : versions) {
    if (rs.beats_seen > 1 &&
        std::none_of(rs.sources.begin(), rs.sources.end(), [&](int64_t key) { return same(v, key); }))
      continue;
    if (!same_bytes(v.data, beat.data, v.known)) continue;
    if (v.poison_known && beat.resp != (v.poison ? kRespSlverr : kRespOkay)) continue;
    keep.push_back(v.key);
    if (v.seg >= 0) keep.push_back(-1 - v.seg);
    unknown &= ~v.known;
  }
  if (keep.empty()) {
    if (versions.empty())
      return fail(Check::r_data, head + "no version of the line may be returned yet (a same-ID write is not complete)");
    const Version& v = versions.back();
    std::string what = head + "matches none of " + std::to_string(versions.size()) + " allowed versions" +
                       (rs.beats_seen > 1 ? " consistent with the earlier beats of this line" : "") +
                       "; against the newest: " + byte_diff(v.data, beat.data, v.known);
    if (v.poison_known && beat.resp != (v.poison ? kRespSlverr : kRespOkay))
      what += std::string("; RRESP expected ") + resp_name(v.poison ? kRespSlverr : kRespOkay) + " seen " +
              resp_name(beat.resp);
    return fail(Check::r_data, what);
  }
  rs.sources = keep;
  stats_.unchecked_bytes += static_cast<uint64_t>(__builtin_popcountll(unknown));
  pass(Check::r_data);
  return error_count_ == errors_before;
}

// reset

void Model::reset_assert() {
  in_reset_ = true;
  stats_.resets++;
  for (auto& [laddr, rec] : lines_) {
    for (int index : rec.open) {
      segs_[index].lost = true;
      stats_.dropped_by_reset++;
    }
    rec.open.clear();
  }
  for (Burst& burst : bursts_)
    if (!burst.answered) burst.lost = true;
  for (int index : r_queue_) rbursts_[index].lost = true;
  chain_.clear();
  b_queue_.clear();
  w_queue_.clear();
  w_early_.clear();
  r_queue_.clear();

  config_ = Config{};
  config_cycle_ = ~uint64_t{0};
  ctrl_reg_ = 1;
  win_regs_ = {};
}

void Model::reset_release() { in_reset_ = false; }

// end of test

bool Model::end_of_test() {
  const uint64_t errors_before = error_count_;
  for (const Burst& burst : bursts_)
    if (!burst.answered && !burst.lost) fail(Check::lost, "no B for AW " + addr_text(burst.a));
  for (size_t i = 0; i < segs_.size(); i++)
    if (!segs_[i].posted && !segs_[i].lost) fail(Check::lost, seg_name(static_cast<int>(i)) + " never posted");
  for (int index : r_queue_) fail(Check::lost, "read AR " + addr_text(rbursts_[index].a) + " not fully returned");
  if (!w_early_.empty()) fail(Check::axi_use, std::to_string(w_early_.size()) + " W beats without an AW");
  if (error_count_ == errors_before) pass(Check::lost);
  return error_count_ == errors_before;
}

std::vector<uint8_t> Model::candidates(const LineRec& rec, unsigned byte) const {
  std::vector<const Writer*> touching;
  for (const Writer& writer : rec.writers)
    if (has(writer.be, byte)) touching.push_back(&writer);
  std::vector<uint8_t> out;
  if (touching.empty()) return out;

  // bridge writes of one line are in allocation order; another agent's write is ordered against
  // a bridge write only when one ended before the other started
  const Writer* newest = touching.front();
  for (const Writer* writer : touching)
    if (writer->end > newest->end) newest = writer;
  auto before = [](const Writer* x, const Writer* y) {
    return x->end < y->start || (x->seg >= 0 && y->seg >= 0 && x->seg < y->seg);
  };
  for (const Writer* x : touching) {
    if (x->end < newest->start) continue;
    bool later = false;
    for (const Writer* y : touching)
      if (y != x && before(x, y)) later = true;
    if (!later && std::find(out.begin(), out.end(), x->data[byte]) == out.end()) out.push_back(x->data[byte]);
  }
  return out;
}

bool Model::check_memory(const std::function<HomeLine(uint64_t)>& home) {
  const uint64_t errors_before = error_count_;
  for (const auto& [laddr, rec] : lines_) {
    const HomeLine seen = home(laddr);
    const State& last = rec.states.back();
    const std::string head = "line " + hex(laddr) + ": ";

    const std::string diff = byte_diff(last.data, seen.data, last.known);
    std::string loose;
    for (unsigned j = 0; j < kLineBytes && loose.empty(); j++) {
      const std::vector<uint8_t> allowed = candidates(rec, j);
      if (allowed.empty() || std::find(allowed.begin(), allowed.end(), seen.data[j]) != allowed.end()) continue;
      char text[48];
      std::snprintf(text, sizeof text, "byte %u holds %02x, allowed", j, seen.data[j]);
      loose = text;
      for (uint8_t value : allowed) {
        std::snprintf(text, sizeof text, " %02x", value);
        loose += text;
      }
    }
    if (!diff.empty())
      fail(Check::mem_final, head + "differs from the writes in the order the home took them: " + diff);
    else if (!loose.empty())
      fail(Check::mem_final, head + loose);
    else
      pass(Check::mem_final);

    if (last.poison_known && seen.poison != last.poison)
      fail(Check::poison_final, head + "poison expected " + (last.poison ? "1" : "0") + " seen " +
                                    (seen.poison ? "1" : "0"));
    else
      pass(Check::poison_final);
  }
  return error_count_ == errors_before;
}

// queries

std::vector<uint64_t> Model::lines_written() const {
  std::vector<uint64_t> out;
  for (const auto& [laddr, rec] : lines_)
    if (std::any_of(rec.writers.begin(), rec.writers.end(), [](const Writer& w) { return w.seg >= 0; }))
      out.push_back(laddr);
  return out;
}

std::vector<uint64_t> Model::lines_at_risk() const {
  std::vector<uint64_t> out;
  for (const auto& [laddr, rec] : lines_)
    if (!rec.open.empty()) out.push_back(laddr);
  return out;
}

bool Model::line_at_risk(uint64_t laddr) const {
  const LineRec* rec = find_line(laddr);
  return rec && !rec->open.empty();
}

std::vector<uint8_t> Model::byte_candidates(uint64_t addr) const {
  const LineRec* rec = find_line(addr >> 6);
  return rec ? candidates(*rec, static_cast<unsigned>(addr & 63)) : std::vector<uint8_t>{};
}

bool Model::mirror(uint64_t laddr, HomeLine& line, Mask& known, bool& poison_known) const {
  const LineRec* rec = find_line(laddr);
  if (!rec) return false;
  const State& last = rec->states.back();
  line.data = last.data;
  line.poison = last.poison;
  known = last.known;
  poison_known = last.poison_known;
  return true;
}

void Model::print_stats(std::ostream& os) const {
  os << "refmodel: aw " << stats_.aw << " w " << stats_.w << " b " << stats_.b << " ar " << stats_.ar << " r "
     << stats_.r << " segments " << stats_.segments << " posted " << stats_.posted << " stashed " << stats_.stashed
     << " dropped by reset " << stats_.dropped_by_reset << " external writes " << stats_.ext_writes << " resets "
     << stats_.resets << " unchecked read bytes " << stats_.unchecked_bytes << "\n";
  for (unsigned c = 0; c < kNumChecks; c++)
    os << "refmodel: " << check_name(static_cast<Check>(c)) << " checked " << stats_.checked[c] << " failed "
       << stats_.failed[c] << "\n";
  os << "refmodel: " << error_count_ << " errors\n";
}

}  // namespace bnt_ref
