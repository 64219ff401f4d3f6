#pragma once

#include <memory>

#include "tb_common.h"

namespace feedtb {

struct RxPins {
  uint8_t tvalid = 0;
  Beat tdata{};
  uint64_t tkeep = 0;
  uint8_t tlast = 0;
  uint8_t tuser = 0;
};

struct StreamOut {
  uint8_t tvalid = 0;
  uint8_t tready = 0;
  Beat tdata{};
  uint64_t tkeep = 0;
  uint8_t tlast = 0;
};

// every pin of bnt_feed but the clock
struct Ports {
  uint8_t i_rst_n = 0;
  RxPins rx[kNumLines];
  StreamOut tx;
  StreamOut rec;

  uint8_t i_psel = 0, i_penable = 0, i_pwrite = 0;
  uint16_t i_paddr = 0;
  uint32_t i_pwdata = 0;
  uint8_t i_pstrb = 0, i_pprot = 0;
  uint8_t o_pready = 0;
  uint32_t o_prdata = 0;
  uint8_t o_pslverr = 0;
  uint8_t o_irq = 0;
};

// the design behind the pins: inputs settled with the clock low, then the rising edge
class Design {
 public:
  virtual ~Design() = default;
  virtual void settle(Ports& ports) = 0;
  virtual void edge() = 0;
  // an assertion, $error or $fatal of the design since the last call
  virtual bool take_error() = 0;
};

std::unique_ptr<Design> make_design(const std::vector<std::string>& args);
std::unique_ptr<Design> make_reference_design();

}  // namespace feedtb
