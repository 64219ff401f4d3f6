#include "tb_apb.h"


namespace tb {

void ApbMaster::drive(Ports* dut, uint64_t, bool reset) {
  if (reset) phase_ = 0;
  bool busy = !reset && !queue_.empty();
  if (busy && phase_ == 0) phase_ = 1;
  dut->i_psel = busy;
  dut->i_penable = busy && phase_ == 2;
  dut->i_pprot = 0;
  if (busy) {
    const ApbOp& op = queue_.front();
    dut->i_pwrite = op.write;
    dut->i_paddr = op.addr;
    dut->i_pwdata = op.write ? op.data : 0;
    dut->i_pstrb = op.write ? op.strobe : 0;
  } else {
    dut->i_pwrite = 0;
    dut->i_paddr = 0;
    dut->i_pwdata = 0;
    dut->i_pstrb = 0;
  }
}

void ApbMaster::sample(Ports* dut, uint64_t cycle, bool reset, bool reset_cycle) {
  done_ = false;
  if (reset_cycle && dut->o_pready) log_.error(cycle, "apb", "PREADY high in a reset cycle");
  if (reset_cycle && (dut->o_pslverr || dut->o_irq)) log_.error(cycle, "apb", "PSLVERR or IRQ high in a reset cycle");
  if (reset || reset_cycle || queue_.empty()) return;
  if (phase_ == 2) {
    if (!dut->o_pready) {
      log_.error(cycle, "apb", "PREADY low at 0x%03x", queue_.front().addr);
      return;
    }
    done_ = true;
    rdata_ = dut->o_prdata;
    slverr_ = dut->o_pslverr;
  }
}

void ApbMaster::update(uint64_t cycle) {
  if (queue_.empty()) return;
  if (phase_ == 1) {
    phase_ = 2;
    return;
  }
  if (!done_) return;
  ApbOp op = std::move(queue_.front());
  queue_.pop_front();
  phase_ = 0;
  observer_.apb(cycle, op.write, op.addr, op.write ? op.data : rdata_, slverr_);
  if (op.done) op.done(cycle, op.write ? 0 : rdata_, slverr_);
}

}  // namespace tb
