#include "tb_common.h"

namespace feedtb {

namespace {

const char* line_names[kLineCounters] = {
    "FRAMES",     "RECORD",      "CONTROL",     "DUPLICATE", "ERR_TUSER", "ERR_LENGTH",
    "ERR_IPV4",   "ERR_PROTO",   "ERR_FRAG",    "ERR_CHANNEL", "ERR_SESSION", "OVF_CELLS",
    "OVF_HOLD",   "DRAIN",       "RESYNC",      "RETX"};

}  // namespace

const char* outcome_name(int index) { return index >= 0 && index < kLineCounters ? line_names[index] : "?"; }

const char* counter_name(int k) {
  static const char* global_names[kGlobalCounters] = {"REC_DATA", "REC_GAP",      "REC_END",   "MSG_LOST",
                                                      "REQUESTS", "RETX_TIMEOUT", "REC_STALL", "SEQ_STALL"};
  static char text[kNumCounters][24];
  if (k < 0 || k >= kNumCounters) return "?";
  if (k < 2 * kLineCounters) {
    snprintf(text[k], sizeof(text[k]), "%s_%s", line_names[k % kLineCounters], k < kLineCounters ? "A" : "B");
    return text[k];
  }
  return global_names[k - 2 * kLineCounters];
}

const char* mode_name(int mode) {
  switch (mode) {
    case kModeOff: return "OFF";
    case kModeArmed: return "ARMED";
    case kModeRun: return "RUN";
    case kModeWait: return "WAIT";
    case kModeRecover: return "RECOVER";
    case kModeEnded: return "ENDED";
    default: return "MODE?";
  }
}

std::string hex_bytes(const uint8_t* data, size_t bytes) {
  std::string text;
  char byte[4];
  for (size_t i = 0; i < bytes; i++) {
    snprintf(byte, sizeof(byte), "%02x", data[i]);
    text += byte;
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
  if (errors_ <= limit_) fprintf(stdout, "  error: %s\n", full);
  if (errors_ == limit_ + 1) fprintf(stdout, "  (further errors counted, not printed)\n");
}

void Log::info(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  fputs("  ", stdout);
  vfprintf(stdout, fmt, args);
  fputs("\n", stdout);
  va_end(args);
}

}  // namespace feedtb
