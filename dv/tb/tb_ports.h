#pragma once

#include <memory>

#include "tb_common.h"

namespace tb {

// every pin of bnt_iocb but the clock, as the harness sees it
struct Ports {
  uint8_t i_rst_n = 0;

  uint8_t i_awvalid = 0, o_awready = 0;
  uint8_t i_awid = 0;
  uint64_t i_awaddr = 0;
  uint8_t i_awlen = 0, i_awsize = 0, i_awburst = 0, i_awlock = 0, i_awcache = 0, i_awprot = 0, i_awqos = 0,
          i_awregion = 0, i_awuser = 0;

  uint8_t i_wvalid = 0, o_wready = 0;
  Line i_wdata{};
  uint64_t i_wstrb = 0;
  uint8_t i_wlast = 0, i_wuser = 0;

  uint8_t o_bvalid = 0, i_bready = 0, o_bid = 0, o_bresp = 0;

  uint8_t i_arvalid = 0, o_arready = 0;
  uint8_t i_arid = 0;
  uint64_t i_araddr = 0;
  uint8_t i_arlen = 0, i_arsize = 0, i_arburst = 0, i_arlock = 0, i_arcache = 0, i_arprot = 0, i_arqos = 0,
          i_arregion = 0;

  uint8_t o_rvalid = 0, i_rready = 0, o_rid = 0;
  Line o_rdata{};
  uint8_t o_rresp = 0, o_rlast = 0;

  uint8_t i_psel = 0, i_penable = 0, i_pwrite = 0;
  uint16_t i_paddr = 0;
  uint32_t i_pwdata = 0;
  uint8_t i_pstrb = 0, i_pprot = 0, o_pready = 0;
  uint32_t o_prdata = 0;
  uint8_t o_pslverr = 0, o_irq = 0;

  uint8_t o_hp_active = 0;

  uint8_t o_hp_req_valid = 0, i_hp_req_ready = 0, o_hp_req_op = 0, o_hp_req_tag = 0;
  uint64_t o_hp_req_addr = 0;

  uint8_t o_hp_wd_valid = 0, i_hp_wd_ready = 0, o_hp_wd_op = 0, o_hp_wd_tag = 0;
  uint64_t o_hp_wd_addr = 0, o_hp_wd_be = 0;
  uint8_t o_hp_wd_core = 0, o_hp_wd_poison = 0;
  Line o_hp_wd_data{};

  uint8_t i_hp_snp_valid = 0, o_hp_snp_ready = 0, i_hp_snp_tag = 0;
  uint64_t i_hp_snp_addr = 0;

  uint8_t o_hp_sr_valid = 0, i_hp_sr_ready = 0, o_hp_sr_op = 0, o_hp_sr_tag = 0, o_hp_sr_poison = 0;
  Line o_hp_sr_data{};

  uint8_t i_hp_rsp_valid = 0, o_hp_rsp_ready = 0, i_hp_rsp_tag = 0;

  uint8_t i_hp_rd_valid = 0, o_hp_rd_ready = 0, i_hp_rd_op = 0, i_hp_rd_tag = 0, i_hp_rd_poison = 0;
  Line i_hp_rd_data{};
};

inline void put_line(Line& pins, const Line& data) { pins = data; }
inline const Line& get_line(const Line& pins) { return pins; }

// the design under test behind the pins, settled and then clocked
class Design {
 public:
  virtual ~Design() = default;
  virtual void settle(Ports& ports) = 0;
  virtual void edge(Ports& ports) = 0;
  // a design assertion, $error or $fatal since the last call
  virtual bool take_error() = 0;
};

std::unique_ptr<Design> make_design(const std::vector<std::string>& args);

}  // namespace tb
