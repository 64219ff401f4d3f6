#include <memory>

#include "Vbnt_iocb.h"
#include "tb_dut.h"
#include "tb_ports.h"
#include "verilated.h"

namespace tb {

namespace {

class VerilatedDesign : public Design {
 public:
  explicit VerilatedDesign(const std::vector<std::string>& args) {
    context_ = std::make_unique<VerilatedContext>();
    std::vector<const char*> argv;
    for (const auto& arg : args) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->fatalOnError(false);
    model_ = std::make_unique<Vbnt_iocb>(context_.get(), "bnt_iocb");
    model_->i_clk = 0;
    model_->i_rst_n = 0;
  }
  ~VerilatedDesign() override {
    model_->final();
#if VM_COVERAGE
    // the name comes from +verilator+coverage+file, so parallel runs keep their own
    context_->coveragep()->write();
#endif
  }

  void settle(Ports& ports) override {
    Vbnt_iocb* dut = model_.get();
    dut->i_rst_n = ports.i_rst_n;
    dut->i_awvalid = ports.i_awvalid;
    dut->i_awid = ports.i_awid;
    dut->i_awaddr = ports.i_awaddr;
    dut->i_awlen = ports.i_awlen;
    dut->i_awsize = ports.i_awsize;
    dut->i_awburst = ports.i_awburst;
    dut->i_awlock = ports.i_awlock;
    dut->i_awcache = ports.i_awcache;
    dut->i_awprot = ports.i_awprot;
    dut->i_awqos = ports.i_awqos;
    dut->i_awregion = ports.i_awregion;
    dut->i_awuser = ports.i_awuser;
    dut->i_wvalid = ports.i_wvalid;
    put_line(dut->i_wdata, ports.i_wdata);
    dut->i_wstrb = ports.i_wstrb;
    dut->i_wlast = ports.i_wlast;
    dut->i_wuser = ports.i_wuser;
    dut->i_bready = ports.i_bready;
    dut->i_arvalid = ports.i_arvalid;
    dut->i_arid = ports.i_arid;
    dut->i_araddr = ports.i_araddr;
    dut->i_arlen = ports.i_arlen;
    dut->i_arsize = ports.i_arsize;
    dut->i_arburst = ports.i_arburst;
    dut->i_arlock = ports.i_arlock;
    dut->i_arcache = ports.i_arcache;
    dut->i_arprot = ports.i_arprot;
    dut->i_arqos = ports.i_arqos;
    dut->i_arregion = ports.i_arregion;
    dut->i_rready = ports.i_rready;
    dut->i_psel = ports.i_psel;
    dut->i_penable = ports.i_penable;
    dut->i_pwrite = ports.i_pwrite;
    dut->i_paddr = ports.i_paddr;
    dut->i_pwdata = ports.i_pwdata;
    dut->i_pstrb = ports.i_pstrb;
    dut->i_pprot = ports.i_pprot;
    dut->i_hp_req_ready = ports.i_hp_req_ready;
    dut->i_hp_wd_ready = ports.i_hp_wd_ready;
    dut->i_hp_snp_valid = ports.i_hp_snp_valid;
    dut->i_hp_snp_tag = ports.i_hp_snp_tag;
    dut->i_hp_snp_addr = ports.i_hp_snp_addr;
    dut->i_hp_sr_ready = ports.i_hp_sr_ready;
    dut->i_hp_rsp_valid = ports.i_hp_rsp_valid;
    dut->i_hp_rsp_tag = ports.i_hp_rsp_tag;
    dut->i_hp_rd_valid = ports.i_hp_rd_valid;
    dut->i_hp_rd_op = ports.i_hp_rd_op;
    dut->i_hp_rd_tag = ports.i_hp_rd_tag;
    dut->i_hp_rd_poison = ports.i_hp_rd_poison;
    put_line(dut->i_hp_rd_data, ports.i_hp_rd_data);

    dut->i_clk = 0;
    dut->eval();
    context_->timeInc(1);

    ports.o_awready = dut->o_awready;
    ports.o_wready = dut->o_wready;
    ports.o_bvalid = dut->o_bvalid;
    ports.o_bid = dut->o_bid;
    ports.o_bresp = dut->o_bresp;
    ports.o_arready = dut->o_arready;
    ports.o_rvalid = dut->o_rvalid;
    ports.o_rid = dut->o_rid;
    ports.o_rdata = get_line(dut->o_rdata);
    ports.o_rresp = dut->o_rresp;
    ports.o_rlast = dut->o_rlast;
    ports.o_pready = dut->o_pready;
    ports.o_prdata = dut->o_prdata;
    ports.o_pslverr = dut->o_pslverr;
    ports.o_irq = dut->o_irq;
    ports.o_hp_active = dut->o_hp_active;
    ports.o_hp_req_valid = dut->o_hp_req_valid;
    ports.o_hp_req_op = dut->o_hp_req_op;
    ports.o_hp_req_tag = dut->o_hp_req_tag;
    ports.o_hp_req_addr = dut->o_hp_req_addr;
    ports.o_hp_wd_valid = dut->o_hp_wd_valid;
    ports.o_hp_wd_op = dut->o_hp_wd_op;
    ports.o_hp_wd_tag = dut->o_hp_wd_tag;
    ports.o_hp_wd_addr = dut->o_hp_wd_addr;
    ports.o_hp_wd_be = dut->o_hp_wd_be;
    ports.o_hp_wd_core = dut->o_hp_wd_core;
    ports.o_hp_wd_poison = dut->o_hp_wd_poison;
    ports.o_hp_wd_data = get_line(dut->o_hp_wd_data);
    ports.o_hp_snp_ready = dut->o_hp_snp_ready;
    ports.o_hp_sr_valid = dut->o_hp_sr_valid;
    ports.o_hp_sr_op = dut->o_hp_sr_op;
    ports.o_hp_sr_tag = dut->o_hp_sr_tag;
    ports.o_hp_sr_poison = dut->o_hp_sr_poison;
    ports.o_hp_sr_data = get_line(dut->o_hp_sr_data);
    ports.o_hp_rsp_ready = dut->o_hp_rsp_ready;
    ports.o_hp_rd_ready = dut->o_hp_rd_ready;
  }

  void edge(Ports&) override {
    model_->i_clk = 1;
    model_->eval();
    context_->timeInc(1);
  }

  bool take_error() override {
    bool error = context_->gotError() || context_->gotFinish();
    context_->gotError(false);
    context_->gotFinish(false);
    return error;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbnt_iocb> model_;
};

}  // namespace

std::unique_ptr<Design> make_design(const std::vector<std::string>& args) {
  return std::make_unique<VerilatedDesign>(args);
}

}  // namespace tb
