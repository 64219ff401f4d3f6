#include "tb_ref.h"

namespace tb {

namespace {

bnt_ref::Line to_ref(const Line& data) {
  bnt_ref::Line out;
  for (int i = 0; i < kLineBytes; i++) out[i] = data[i];
  return out;
}

}  // namespace

RefAdapter::RefAdapter(Log& log) : log_(log) {
  model_.on_error = [this](const std::string& what) { log_.error(cycle_, "model", "%s", what.c_str()); };
}

void RefAdapter::cycle(uint64_t cycle) {
  cycle_ = cycle;
  model_.set_cycle(cycle);
}

void RefAdapter::initial_memory(std::function<bnt_ref::HomeLine(uint64_t)> initial) {
  model_.set_initial_memory(std::move(initial));
}

void RefAdapter::reset_begin(uint64_t cycle) {
  cycle_ = cycle;
  model_.reset_assert();
}

void RefAdapter::reset_end(uint64_t cycle) {
  cycle_ = cycle;
  model_.reset_release();
}

void RefAdapter::aw(uint64_t, const AwEvent& event) {
  bnt_ref::Addr addr;
  addr.id = static_cast<uint8_t>(event.id);
  addr.addr = event.addr;
  addr.len = static_cast<uint8_t>(event.len);
  addr.size = static_cast<uint8_t>(event.size);
  addr.burst = static_cast<uint8_t>(event.burst);
  addr.user = static_cast<uint8_t>(event.user);
  model_.aw(addr);
}

void RefAdapter::w(uint64_t, const WEvent& event) {
  bnt_ref::WBeat beat;
  beat.data = to_ref(event.data);
  beat.strb = event.strb;
  beat.poison = event.poison;
  beat.last = event.last;
  model_.w(beat);
}

void RefAdapter::b(uint64_t, int id, int resp) { model_.b(static_cast<uint8_t>(id), static_cast<uint8_t>(resp)); }

void RefAdapter::ar(uint64_t, const ArEvent& event) {
  bnt_ref::Addr addr;
  addr.id = static_cast<uint8_t>(event.id);
  addr.addr = event.addr;
  addr.len = static_cast<uint8_t>(event.len);
  addr.size = static_cast<uint8_t>(event.size);
  addr.burst = static_cast<uint8_t>(event.burst);
  model_.ar(addr);
}

void RefAdapter::r(uint64_t, const REvent& event) {
  bnt_ref::RBeat beat;
  beat.id = static_cast<uint8_t>(event.id);
  beat.data = to_ref(event.data);
  beat.resp = static_cast<uint8_t>(event.resp);
  beat.last = event.last;
  model_.r(beat);
}

void RefAdapter::req(uint64_t, const ReqEvent&) {}

void RefAdapter::grant(uint64_t, int) {}

void RefAdapter::rdd(uint64_t, const RddEvent&, uint64_t) {}

void RefAdapter::wd(uint64_t, const WdEvent& event, const Line& before, bool before_poison) {
  bnt_ref::WdMsg msg;
  msg.op = event.op == kWdStash ? bnt_ref::WdOp::wr_stash : bnt_ref::WdOp::wb;
  msg.tag = static_cast<uint8_t>(event.tag);
  msg.laddr = event.line;
  msg.be = event.be;
  msg.core = static_cast<uint8_t>(event.core);
  msg.poison = event.poison;
  msg.data = to_ref(event.data);
  bnt_ref::HomeLine old;
  old.data = to_ref(before);
  old.poison = before_poison;
  model_.hp_write(msg, old);
}

void RefAdapter::home_read(uint64_t, uint64_t line, const Line& data, bool poison) {
  bnt_ref::HomeLine now;
  now.data = to_ref(data);
  now.poison = poison;
  model_.home_read(line, now);
}

void RefAdapter::snp(uint64_t, int, uint64_t) {}

void RefAdapter::sr(uint64_t, const SrEvent&, uint64_t) {}

void RefAdapter::apb(uint64_t, bool write, uint32_t addr, uint32_t data, bool slverr) {
  if (write && !slverr) model_.apb_write(static_cast<uint16_t>(addr), data);
}

void RefAdapter::agent_write(uint64_t, int, uint64_t line, uint64_t mask, const Line& data) {
  model_.external_write(line, to_ref(data), mask, false);
}

void RefAdapter::agent_read(uint64_t, int, uint64_t line, const Line& data, bool poison) {
  bnt_ref::HomeLine now;
  now.data = to_ref(data);
  now.poison = poison;
  model_.home_state(line, now);
}

}  // namespace tb
