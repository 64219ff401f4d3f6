#include "tb_tests.h"
#include "tb_traffic.h"

namespace feedtb {

// reset in mid-frame, in mid-gap and with a request outstanding, then a frame that starts in
// the first cycle after reset
FEED_TEST(t_reset, 1000000) {
  env.start();
  std::vector<int> channels;
  for (int c = 0; c < kNumChannels; c++) {
    env.enable(c, false, c < 8);
    channels.push_back(c);
  }
  env.server.policy.latency = 3000;

  TrafficConfig config;
  config.channels = channels;
  config.packets = 4000;
  config.rate_percent = 80;
  config.loss_both = 1;
  config.skew = 30;
  Traffic traffic(env, config);

  // run until a channel holds packets with a request outstanding, and line A is in a frame
  bool held = false;
  while (!held && traffic.generated < config.packets) {
    traffic.step(100);
    for (int c = 0; c < 8 && !held; c++) {
      uint32_t status = env.apb_read(channel_reg(c, kChStatus));
      held = (status & 7) == kModeRecover && (status >> 16 & 0x7ff) > 0;
    }
  }
  expect(env, held, "no channel held packets with a request outstanding");
  env.run_until([&] { return env.lines[0].frame_offset() >= kBeatBytes && env.lines[0].in_frame(); }, 2000,
                "line A in mid-frame");
  bool answer_due = false;
  for (int l = 0; l < kNumLines; l++) answer_due = answer_due || env.lines[l].queued() > 0;
  traffic.config.packets = traffic.generated;
  env.reset(5);

  // an access in the first cycle after reset sees reset values
  uint32_t skew = env.apb_read(kRegSkewWindow);
  uint32_t id = env.apb_read(kRegId);
  uint32_t cells = env.apb_read(kRegFreeCells);
  uint32_t holds = env.apb_read(kRegHoldFree);
  expect(env, skew == 0 && id == kIdValue, "after reset SKEW_WINDOW 0x%x, ID 0x%08x", skew, id);
  expect(env, cells == (kCellsPerBank | kCellsPerBank << 16) && holds == (kHoldDescriptors | kHoldDescriptors << 16),
         "after reset FREE_CELLS 0x%08x, HOLD_FREE 0x%08x", cells, holds);
  for (int c = 0; c < kNumChannels; c++) {
    if ((env.apb_read(channel_reg(c, kChStatus)) & 7) != kModeOff) env.log.error(env.cycle(), "test", "channel %d on after reset", c);
  }

  // the frames in flight and the late answers meet channels that are off
  traffic.run(200000);
  settle(env, 100);
  expect(env, env.ledger.line[0][kResync] == 1 && env.ledger.line[1][kResync] == 1, "harness expects RESYNC 1 a line");
  env.finish();
  uint64_t errors = env.last_counters[line_counter(0, kErrChannel)] + env.last_counters[line_counter(1, kErrChannel)];

  // a frame that starts in the first cycle after reset is discarded
  uint64_t first = env.cycle() + 6;
  PacketPlan plan;
  plan.channel = 0;
  plan.seq = env.settings.channels[0].start;
  plan.count = 2;
  env.send(1, plan, first * kWireUnit);
  env.send(0, plan, (first + 40) * kWireUnit);
  size_t on_b = env.frames.size() - 2;
  env.reset(6);
  env.run_until([&] { return env.lines_idle(); }, 1000, "lines idle");
  expect(env, env.frames[on_b].first_cycle == first, "frame on line B started at %llu, reset ended at %llu",
         static_cast<unsigned long long>(env.frames[on_b].first_cycle), static_cast<unsigned long long>(first));
  env.step(10);
  for (int l = 0; l < kNumLines; l++) {
    uint64_t resync = env.read_counter(line_counter(l, kResync));
    uint64_t frames = env.read_counter(line_counter(l, kFrames));
    expect(env, resync == 1 && frames == 0, "line %c: RESYNC %llu, FRAMES %llu after its first frame", "AB"[l],
           static_cast<unsigned long long>(resync), static_cast<unsigned long long>(frames));
  }

  // and the block runs again
  env.program_globals();
  env.checker.allow_gaps = false;
  for (int c = 0; c < 4; c++) {
    env.settings.channels[c].start = 1000 * static_cast<uint64_t>(c + 1);
    env.enable(c);
  }
  TrafficConfig again;
  again.channels = {0, 1, 2, 3};
  again.packets = 400;
  again.skew = 20;
  Traffic second(env, again);
  second.run(100000);
  env.finish();
  all_delivered(env, second);
  note(env, "reset with held packets, a request outstanding%s and line A in mid-frame; %llu frames after it met channels that were off",
       answer_due ? ", answers due" : "", static_cast<unsigned long long>(errors));
}

}  // namespace feedtb
