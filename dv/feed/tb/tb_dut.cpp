#include <memory>

#include "Vbnt_feed.h"
#include "tb_ports.h"
#include "verilated.h"

namespace feedtb {

namespace {

template <std::size_t Words>
void put_beat(VlWide<Words>& wide, const Beat& data) {
  static_assert(Words * 4 == kBeatBytes, "one beat is one data word");
  for (std::size_t i = 0; i < Words; i++) {
    wide[i] = static_cast<uint32_t>(data[4 * i]) | static_cast<uint32_t>(data[4 * i + 1]) << 8 |
              static_cast<uint32_t>(data[4 * i + 2]) << 16 | static_cast<uint32_t>(data[4 * i + 3]) << 24;
  }
}

template <std::size_t Words>
void get_beat(const VlWide<Words>& wide, Beat& data) {
  for (std::size_t i = 0; i < Words; i++) {
    uint32_t word = wide[i];
    for (int j = 0; j < 4; j++) data[4 * i + j] = static_cast<uint8_t>(word >> (8 * j));
  }
}

class VerilatedDesign : public Design {
 public:
  explicit VerilatedDesign(const std::vector<std::string>& args) {
    context_ = std::make_unique<VerilatedContext>();
    std::vector<const char*> argv;
    for (const auto& arg : args) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->fatalOnError(false);
    model_ = std::make_unique<Vbnt_feed>(context_.get(), "bnt_feed");
    model_->i_clk = 0;
    model_->i_rst_n = 0;
  }
  ~VerilatedDesign() override {
    model_->final();
#if VM_COVERAGE
    // the file name comes from +verilator+coverage+file, so parallel runs keep their own
    context_->coveragep()->write();
#endif
  }

  void settle(Ports& ports) override {
    Vbnt_feed* dut = model_.get();
    dut->i_rst_n = ports.i_rst_n;

    dut->i_rxa_tvalid = ports.rx[0].tvalid;
    put_beat(dut->i_rxa_tdata, ports.rx[0].tdata);
    dut->i_rxa_tkeep = ports.rx[0].tkeep;
    dut->i_rxa_tlast = ports.rx[0].tlast;
    dut->i_rxa_tuser = ports.rx[0].tuser;
    dut->i_rxb_tvalid = ports.rx[1].tvalid;
    put_beat(dut->i_rxb_tdata, ports.rx[1].tdata);
    dut->i_rxb_tkeep = ports.rx[1].tkeep;
    dut->i_rxb_tlast = ports.rx[1].tlast;
    dut->i_rxb_tuser = ports.rx[1].tuser;

    dut->i_tx_tready = ports.tx.tready;
    dut->i_rec_tready = ports.rec.tready;

    dut->i_psel = ports.i_psel;
    dut->i_penable = ports.i_penable;
    dut->i_pwrite = ports.i_pwrite;
    dut->i_paddr = ports.i_paddr;
    dut->i_pwdata = ports.i_pwdata;
    dut->i_pstrb = ports.i_pstrb;
    dut->i_pprot = ports.i_pprot;

    dut->i_clk = 0;
    dut->eval();
    context_->timeInc(1);

    ports.tx.tvalid = dut->o_tx_tvalid;
    get_beat(dut->o_tx_tdata, ports.tx.tdata);
    ports.tx.tkeep = dut->o_tx_tkeep;
    ports.tx.tlast = dut->o_tx_tlast;
    ports.rec.tvalid = dut->o_rec_tvalid;
    get_beat(dut->o_rec_tdata, ports.rec.tdata);
    ports.rec.tkeep = dut->o_rec_tkeep;
    ports.rec.tlast = dut->o_rec_tlast;
    ports.o_pready = dut->o_pready;
    ports.o_prdata = dut->o_prdata;
    ports.o_pslverr = dut->o_pslverr;
    ports.o_irq = dut->o_irq;
  }

  void edge() override {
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
  std::unique_ptr<Vbnt_feed> model_;
};

}  // namespace

std::unique_ptr<Design> make_design(const std::vector<std::string>& args) {
  return std::make_unique<VerilatedDesign>(args);
}

}  // namespace feedtb
