#include "tb_common.h"

namespace tb {

const char* req_name(int op) {
  switch (op) {
    case kReqOwn: return "OWN";
    case kReqOwnD: return "OWN_D";
    case kReqRdOnce: return "RD_ONCE";
    default: return "REQ?";
  }
}

const char* wd_name(int op) { return op == kWdStash ? "WR_STASH" : "WB"; }

const char* sr_name(int op) {
  switch (op) {
    case kSrMiss: return "MISS";
    case kSrInv: return "INV";
    case kSrInvData: return "INV_DATA";
    case kSrWbPend: return "WB_PEND";
    default: return "SR?";
  }
}

Line initial_line(uint64_t line) {
  Line data;
  uint64_t state = line * 0x9e3779b97f4a7c15ull + 0x1234567ull;
  for (int i = 0; i < kLineBytes; i += 8) {
    state ^= state >> 33;
    state *= 0xff51afd7ed558ccdull;
    state ^= state >> 29;
    for (int j = 0; j < 8; j++) data[i + j] = static_cast<uint8_t>(state >> (8 * j));
  }
  return data;
}

std::string hex_line(const Line& data, uint64_t mask) {
  std::string text;
  char byte[4];
  for (int i = kLineBytes - 1; i >= 0; i--) {
    if (mask & (1ull << i)) {
      snprintf(byte, sizeof(byte), "%02x", data[i]);
      text += byte;
    } else {
      text += "..";
    }
    if (i % 16 == 0 && i) text += "_";
  }
  return text;
}

void Log::error(uint64_t cycle, const char* who, const char* fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  char full[1200];
  snprintf(full, sizeof(full), "cycle %llu %s: %s", static_cast<unsigned long long>(cycle), who, text);
  if (errors_ == 0) first_ = full;
  errors_++;
  if (!quiet_ && errors_ <= limit_) fprintf(stdout, "  error: %s\n", full);
  if (!quiet_ && errors_ == limit_ + 1) fprintf(stdout, "  (further errors counted, not printed)\n");
}

void Log::note(const char* fmt, ...) {
  if (quiet_) return;
  va_list args;
  va_start(args, fmt);
  fputs("  ", stdout);
  vfprintf(stdout, fmt, args);
  fputs("\n", stdout);
  va_end(args);
}

}  // namespace tb
