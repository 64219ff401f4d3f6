#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

namespace feedtb {

constexpr int kBeatBytes = 64;
constexpr int kNumChannels = 32;
constexpr int kNumLines = 2;
constexpr int kCellsPerBank = 512;
constexpr int kHoldDescriptors = 128;
constexpr int kRequestBytes = 62;

using Beat = std::array<uint8_t, kBeatBytes>;
using Bytes = std::vector<uint8_t>;

// global registers
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegParam = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegIrqStatus = 0x00c;
constexpr uint32_t kRegIrqEnable = 0x010;
constexpr uint32_t kRegOwnMacLo = 0x014;
constexpr uint32_t kRegOwnMacHi = 0x018;
constexpr uint32_t kRegOwnIp = 0x01c;
constexpr uint32_t kRegOwnPort = 0x020;
constexpr uint32_t kRegGwMacLo = 0x024;
constexpr uint32_t kRegGwMacHi = 0x028;
constexpr uint32_t kRegSkewWindow = 0x02c;
constexpr uint32_t kRegRetxTimeout = 0x030;
constexpr uint32_t kRegRetxLimits = 0x034;
constexpr uint32_t kRegFreeCells = 0x038;
constexpr uint32_t kRegHoldFree = 0x03c;
constexpr uint32_t kRegCntLo = 0x100;
constexpr uint32_t kRegCntHi = 0x104;
constexpr uint32_t kCntStride = 8;
constexpr uint32_t kRegChannel = 0x800;
constexpr uint32_t kChannelStride = 64;

constexpr uint32_t kIdValue = 0x46440100;
constexpr uint32_t kCtrlCntClr = 1u << 1;

// channel table offsets
constexpr uint32_t kChCtrl = 0x00;
constexpr uint32_t kChGroupIp = 0x04;
constexpr uint32_t kChGroupPort = 0x08;
constexpr uint32_t kChServerIp = 0x0c;
constexpr uint32_t kChServerPort = 0x10;
constexpr uint32_t kChHoldLimit = 0x14;
constexpr uint32_t kChSession0 = 0x18;
constexpr uint32_t kChSession1 = 0x1c;
constexpr uint32_t kChSession2 = 0x20;
constexpr uint32_t kChStartLo = 0x24;
constexpr uint32_t kChStartHi = 0x28;
constexpr uint32_t kChStatus = 0x30;
constexpr uint32_t kChELo = 0x34;
constexpr uint32_t kChEHi = 0x38;

// cycles within which a CH_CTRL write shows in CH_STATUS
constexpr int kCtrlSettle = 8;

constexpr uint32_t kChEnable = 1u << 0;
constexpr uint32_t kChLearn = 1u << 1;
constexpr uint32_t kChRetx = 1u << 2;

inline uint32_t channel_reg(int channel, uint32_t offset) {
  return kRegChannel + kChannelStride * static_cast<uint32_t>(channel) + offset;
}

enum Mode { kModeOff = 0, kModeArmed = 1, kModeRun = 2, kModeWait = 3, kModeRecover = 4, kModeEnded = 5 };

enum IrqBit { kIrqGap = 0, kIrqEnd = 1, kIrqOverflow = 2, kIrqError = 3, kIrqDrained = 4 };

// line counters, k = 16 x line + index
enum LineCounter {
  kFrames,
  kRecord,
  kControl,
  kDuplicate,
  kErrTuser,
  kErrLength,
  kErrIpv4,
  kErrProto,
  kErrFrag,
  kErrChannel,
  kErrSession,
  kOvfCells,
  kOvfHold,
  kDrain,
  kResync,
  kRetx,
  kLineCounters
};

// global counters, k = 32 + index
enum GlobalCounter {
  kRecData,
  kRecGap,
  kRecEnd,
  kMsgLost,
  kRequests,
  kRetxTimeout,
  kRecStall,
  kSeqStall,
  kGlobalCounters
};

constexpr int kNumCounters = 2 * kLineCounters + kGlobalCounters;

inline int line_counter(int line, int index) { return kLineCounters * line + index; }
inline int global_counter(int index) { return 2 * kLineCounters + index; }

const char* counter_name(int k);
// a line counter's name without its line
const char* outcome_name(int index);
const char* mode_name(int mode);

// wire time of one frame in 1e-5 cycles: (F + 24) x 8 x 425 / 100,000 cycles
constexpr uint64_t kWireUnit = 100000;
inline uint64_t wire_units(size_t frame_bytes) { return (frame_bytes + 24) * 3400; }

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t n) { return n == 0 ? 0 : engine_() % n; }
  int range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint64_t>(hi - lo + 1))); }
  // p in percent, resolution 1e-6
  bool percent(double p) { return p > 0 && static_cast<double>(engine_() % 100000000) < p * 1000000.0; }
  void fill(uint8_t* data, size_t bytes) {
    for (size_t i = 0; i < bytes; i++) data[i] = static_cast<uint8_t>(engine_() >> 24);
  }

 private:
  std::mt19937_64 engine_;
};

class Log {
 public:
  void error(uint64_t cycle, const char* who, const char* fmt, ...) __attribute__((format(printf, 4, 5)));
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  int errors() const { return errors_; }
  const std::string& first() const { return first_; }
  void set_limit(int limit) { limit_ = limit; }
  bool verbose() const { return verbose_; }
  void set_verbose(bool verbose) { verbose_ = verbose; }

 private:
  int errors_ = 0;
  int limit_ = 20;
  bool verbose_ = false;
  std::string first_;
};

std::string hex_bytes(const uint8_t* data, size_t bytes);

}  // namespace feedtb
