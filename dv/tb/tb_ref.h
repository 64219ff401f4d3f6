#pragma once

#include "bnt_ref.h"
#include "tb_events.h"

namespace tb {

// feeds the reference model with the port events
class RefAdapter : public Observer {
 public:
  explicit RefAdapter(Log& log);

  bnt_ref::Model& model() { return model_; }
  void cycle(uint64_t cycle);
  void initial_memory(std::function<bnt_ref::HomeLine(uint64_t)> initial);

  void reset_begin(uint64_t cycle) override;
  void reset_end(uint64_t cycle) override;
  void aw(uint64_t cycle, const AwEvent& event) override;
  void w(uint64_t cycle, const WEvent& event) override;
  void b(uint64_t cycle, int id, int resp) override;
  void ar(uint64_t cycle, const ArEvent& event) override;
  void r(uint64_t cycle, const REvent& event) override;
  void req(uint64_t cycle, const ReqEvent& event) override;
  void grant(uint64_t cycle, int tag) override;
  void rdd(uint64_t cycle, const RddEvent& event, uint64_t line) override;
  void wd(uint64_t cycle, const WdEvent& event, const Line& before, bool before_poison) override;
  void home_read(uint64_t cycle, uint64_t line, const Line& data, bool poison) override;
  void snp(uint64_t cycle, int tag, uint64_t line) override;
  void sr(uint64_t cycle, const SrEvent& event, uint64_t line) override;
  void apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override;
  void agent_write(uint64_t cycle, int agent, uint64_t line, uint64_t mask, const Line& data) override;
  void agent_read(uint64_t cycle, int agent, uint64_t line, const Line& data, bool poison) override;

 private:
  Log& log_;
  bnt_ref::Model model_;
  uint64_t cycle_ = 0;
};

}  // namespace tb
