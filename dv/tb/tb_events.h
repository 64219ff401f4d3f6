#pragma once

#include "tb_common.h"

namespace tb {

struct AwEvent {
  int id;
  uint64_t addr;
  int len;
  int size;
  int burst;
  int user;
  bool lock;
};

struct WEvent {
  Line data;
  uint64_t strb;
  bool last;
  bool poison;
};

struct ArEvent {
  int id;
  uint64_t addr;
  int len;
  int size;
  int burst;
  bool lock;
};

struct REvent {
  int id;
  Line data;
  int resp;
  bool last;
};

struct ReqEvent {
  int op;
  int tag;
  uint64_t line;
};

struct WdEvent {
  int op;
  int tag;
  uint64_t line;
  uint64_t be;
  int core;
  bool poison;
  Line data;
};

struct SrEvent {
  int op;
  int tag;
  bool poison;
  Line data;
};

struct RddEvent {
  int op;
  int tag;
  bool poison;
  Line data;
};

// every handshake at the ports, plus what the home and agents do on their side
class Observer {
 public:
  virtual ~Observer() = default;
  virtual void reset_begin(uint64_t cycle) = 0;
  virtual void reset_end(uint64_t cycle) = 0;
  virtual void aw(uint64_t cycle, const AwEvent& event) = 0;
  virtual void w(uint64_t cycle, const WEvent& event) = 0;
  virtual void b(uint64_t cycle, int id, int resp) = 0;
  virtual void ar(uint64_t cycle, const ArEvent& event) = 0;
  virtual void r(uint64_t cycle, const REvent& event) = 0;
  virtual void req(uint64_t cycle, const ReqEvent& event) = 0;
  virtual void grant(uint64_t cycle, int tag) = 0;
  virtual void rdd(uint64_t cycle, const RddEvent& event, uint64_t line) = 0;
  // before is the home's line just ahead of the write
  virtual void wd(uint64_t cycle, const WdEvent& event, const Line& before, bool before_poison) = 0;
  // the home answers a bridge RD_ONCE with this line
  virtual void home_read(uint64_t cycle, uint64_t line, const Line& data, bool poison) = 0;
  virtual void snp(uint64_t cycle, int tag, uint64_t line) = 0;
  virtual void sr(uint64_t cycle, const SrEvent& event, uint64_t line) = 0;
  virtual void apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) = 0;
  virtual void agent_write(uint64_t cycle, int agent, uint64_t line, uint64_t mask, const Line& data) = 0;
  virtual void agent_read(uint64_t cycle, int agent, uint64_t line, const Line& data, bool poison) = 0;
};

}  // namespace tb
