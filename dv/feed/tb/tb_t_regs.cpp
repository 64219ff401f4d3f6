#include "tb_tests.h"

namespace feedtb {

namespace {

struct Field {
  uint32_t addr;
  uint32_t mask;
};

}  // namespace

// reset values, read-write masks, read-only and unmapped addresses, counters and interrupt
FEED_TEST(t_regs, 100000) {
  env.start();
  bool slverr = false;
  uint32_t id = env.apb_read(kRegId, &slverr);
  expect(env, id == kIdValue && !slverr, "ID 0x%08x", id);
  uint32_t param = env.apb_read(kRegParam);
  expect(env, param == (kNumChannels | kCellsPerBank << 8), "PARAM 0x%08x", param);

  std::vector<Field> fields = {{kRegIrqEnable, 0x1f},   {kRegOwnMacLo, ~0u},     {kRegOwnMacHi, 0xffff},
                               {kRegOwnIp, ~0u},        {kRegOwnPort, 0xffff},   {kRegGwMacLo, ~0u},
                               {kRegGwMacHi, 0xffff},   {kRegSkewWindow, 0xffff}, {kRegRetxTimeout, 0xfffff},
                               {kRegRetxLimits, 0xffff000f}};
  for (int c : {0, 17, 31}) {
    for (uint32_t offset : {kChGroupIp, kChServerIp, kChSession0, kChSession1, kChStartLo, kChStartHi})
      fields.push_back({channel_reg(c, offset), ~0u});
    fields.push_back({channel_reg(c, kChGroupPort), 0xffff});
    fields.push_back({channel_reg(c, kChServerPort), 0xffff});
    fields.push_back({channel_reg(c, kChHoldLimit), 0x7ff});
    fields.push_back({channel_reg(c, kChSession2), 0xffff0000});
  }
  for (const Field& field : fields) {
    for (uint32_t pattern : {0xffffffffu, 0xa5c3961eu, 0u}) {
      bool write_error = env.apb_write(field.addr, pattern);
      uint32_t value = env.apb_read(field.addr, &slverr);
      if (write_error || slverr || value != (pattern & field.mask))
        env.log.error(env.cycle(), "test", "0x%03x: wrote 0x%08x, read 0x%08x%s", field.addr, pattern, value,
                      write_error || slverr ? " with o_pslverr" : "");
    }
  }

  // read-only registers refuse writes, unmapped addresses refuse everything
  std::vector<uint32_t> read_only = {kRegId, kRegParam, kRegFreeCells, kRegHoldFree, kRegCntLo, kRegCntHi + 8 * 39,
                                     channel_reg(5, kChStatus), channel_reg(5, kChELo), channel_reg(5, kChEHi)};
  for (uint32_t addr : read_only) {
    uint32_t before = env.apb_read(addr);
    bool error = env.apb_write(addr, ~before);
    uint32_t after = env.apb_read(addr);
    expect(env, error && after == before, "write to read-only 0x%03x: o_pslverr %d, 0x%08x then 0x%08x", addr, error,
           before, after);
  }
  for (uint32_t addr : {0x040u, 0x0fcu, 0x240u, 0x7fcu, channel_reg(3, 0x2c), channel_reg(3, 0x3c)}) {
    bool read_error = false;
    env.apb_read(addr, &read_error);
    bool write_error = env.apb_write(addr, 0x12345678);
    expect(env, read_error && write_error, "unmapped 0x%03x: o_pslverr %d on read, %d on write", addr, read_error,
           write_error);
  }

  // a frame marked bad by the MAC sets ERROR, counted in ERR_TUSER
  env.program_globals();
  env.enable(0);
  env.apb_write(kRegIrqEnable, 1u << kIrqError);
  PacketPlan plan;
  plan.channel = 0;
  plan.seq = env.settings.channels[0].start;
  plan.fault = fr::Fault::tuser;
  env.send(0, plan);
  env.run_until([&] { return env.lines_idle(); }, 200, "frame sent");
  env.step(10);
  uint32_t status = env.apb_read(kRegIrqStatus);
  expect(env, status == (1u << kIrqError) && env.pins().o_irq, "IRQ_STATUS 0x%x, o_irq %d", status, env.pins().o_irq);
  expect(env, env.read_counter(line_counter(0, kErrTuser)) == 1, "ERR_TUSER_A");
  env.apb_write(kRegIrqStatus, 1u << kIrqError);
  env.step(2);
  status = env.apb_read(kRegIrqStatus);
  expect(env, status == 0 && !env.pins().o_irq, "after the W1C write IRQ_STATUS 0x%x, o_irq %d", status,
         env.pins().o_irq);

  // CNT_CLR clears every counter and reads 0
  env.clear_counters();
  env.step(4);
  expect(env, env.apb_read(kRegCtrl) == 0, "CTRL reads back nonzero");
  for (int k = 0; k < kNumCounters; k++) {
    uint64_t value = env.read_counter(k);
    if (value) env.log.error(env.cycle(), "test", "%s is %llu after CNT_CLR", counter_name(k), static_cast<unsigned long long>(value));
  }
  env.finish();
  note(env, "%zu read-write fields, %zu read-only and 6 unmapped addresses", fields.size(), read_only.size());
}

}  // namespace feedtb
