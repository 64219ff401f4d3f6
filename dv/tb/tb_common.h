#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

namespace tb {

constexpr int kLineBytes = 64;
constexpr int kOffsetBits = 6;
constexpr int kNumTrackers = 128;
constexpr int kNumChains = 16;
constexpr int kNumReadEntries = 16;
constexpr int kNumIds = 64;
constexpr int kNumCores = 64;
constexpr int kNumWindows = 8;
constexpr int kNumCounters = 12;
constexpr uint64_t kFullMask = ~0ull;

using Line = std::array<uint8_t, kLineBytes>;

// awuser fields
constexpr int kAwuserStash = 0;
constexpr int kAwuserCoreLsb = 1;
constexpr int kAwuserRelaxed = 7;

constexpr int kBurstFixed = 0;
constexpr int kBurstIncr = 1;
constexpr int kBurstWrap = 2;

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;

// host port opcodes
constexpr int kReqOwn = 0;
constexpr int kReqOwnD = 1;
constexpr int kReqRdOnce = 2;
constexpr int kWdWb = 0;
constexpr int kWdStash = 1;
constexpr int kSrMiss = 0;
constexpr int kSrInv = 1;
constexpr int kSrInvData = 2;
constexpr int kSrWbPend = 3;
constexpr int kRddGrantD = 0;
constexpr int kRddRdData = 1;

// counters in register order
enum Counter {
  kCntCommit,
  kCntStash,
  kCntBerr,
  kCntRerr,
  kCntPoison,
  kCntSnoop,
  kCntSnpHit,
  kCntLoss,
  kCntStarve,
  kCntRdHome,
  kCntRdBuf,
  kCntPerr
};

// registers
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegParam0 = 0x004;
constexpr uint32_t kRegParam1 = 0x008;
constexpr uint32_t kRegCtrl = 0x010;
constexpr uint32_t kRegIrqStatus = 0x020;
constexpr uint32_t kRegIrqEnable = 0x024;
constexpr uint32_t kRegPerrStatus = 0x028;
constexpr uint32_t kRegWinBase = 0x100;
constexpr uint32_t kWinStride = 32;
constexpr uint32_t kRegCntBase = 0x200;
constexpr uint32_t kCntStride = 8;
constexpr uint32_t kIdValue = 0x424E5401;

inline uint64_t line_of(uint64_t addr) { return addr >> kOffsetBits; }
inline uint64_t addr_of(uint64_t line) { return line << kOffsetBits; }

const char* req_name(int op);
const char* wd_name(int op);
const char* sr_name(int op);

// deterministic initial memory contents
Line initial_line(uint64_t line);

std::string hex_line(const Line& data, uint64_t mask = kFullMask);

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t n) { return n == 0 ? 0 : engine_() % n; }
  int range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint64_t>(hi - lo + 1))); }
  bool percent(double p) { return p > 0 && static_cast<double>(engine_() % 1000000) < p * 10000.0; }
  void fill(Line& data) {
    for (int i = 0; i < kLineBytes; i += 8) {
      uint64_t v = engine_();
      for (int j = 0; j < 8; j++) data[i + j] = static_cast<uint8_t>(v >> (8 * j));
    }
  }

 private:
  std::mt19937_64 engine_;
};

// error sink shared by every component of one run
class Log {
 public:
  void error(uint64_t cycle, const char* who, const char* fmt, ...) __attribute__((format(printf, 4, 5)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  int errors() const { return errors_; }
  const std::string& first() const { return first_; }
  void set_limit(int limit) { limit_ = limit; }
  void set_quiet(bool quiet) { quiet_ = quiet; }

 private:
  int errors_ = 0;
  int limit_ = 20;
  bool quiet_ = false;
  std::string first_;
};

}  // namespace tb
