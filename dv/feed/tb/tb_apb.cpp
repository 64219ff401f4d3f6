#include "tb_apb.h"

namespace feedtb {

void ApbMaster::drive(Ports& pins, bool reset, Rng& rng) {
  if (reset) phase_ = 0;
  bool busy = !reset && !queue_.empty();

  // strobes, protection and a read's write data are ignored by the block, so they are random,
  // held from the setup cycle through the access cycle
  if (busy && phase_ == 0) {
    phase_ = 1;
    strobe_ = static_cast<uint8_t>(rng.below(16));
    protection_ = static_cast<uint8_t>(rng.below(8));
    filler_ = static_cast<uint32_t>(rng.next());
  }
  pins.i_psel = busy;
  pins.i_penable = busy && phase_ == 2;
  pins.i_pstrb = busy ? strobe_ : 0;
  pins.i_pprot = busy ? protection_ : 0;
  if (busy) {
    const ApbOp& op = queue_.front();
    pins.i_pwrite = op.write;
    pins.i_paddr = static_cast<uint16_t>(op.addr);
    pins.i_pwdata = op.write ? op.data : filler_;
  } else {
    pins.i_pwrite = 0;
    pins.i_paddr = 0;
    pins.i_pwdata = 0;
  }
}

void ApbMaster::sample(const Ports& pins, uint64_t cycle, bool reset) {
  if (reset || queue_.empty()) return;
  if (phase_ == 1) {
    phase_ = 2;
    return;
  }
  if (phase_ != 2) return;
  if (!pins.o_pready) {
    log_.error(cycle, "apb", "o_pready low in the access cycle of 0x%03x", queue_.front().addr);
    return;
  }
  ApbOp op = std::move(queue_.front());
  queue_.pop_front();
  phase_ = 0;
  if (observer) observer(cycle, op, op.write ? 0 : pins.o_prdata, pins.o_pslverr);
  if (op.done) op.done(cycle, op.write ? 0 : pins.o_prdata, pins.o_pslverr);
}

}  // namespace feedtb
