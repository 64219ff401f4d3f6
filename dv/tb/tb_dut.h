#pragma once

#include "tb_common.h"
#include "verilated.h"

namespace tb {

template <std::size_t Words>
inline void put_line(VlWide<Words>& wide, const Line& data) {
  static_assert(Words * 4 == kLineBytes, "line is one data word");
  for (std::size_t i = 0; i < Words; i++) {
    wide[i] = static_cast<uint32_t>(data[4 * i]) | static_cast<uint32_t>(data[4 * i + 1]) << 8 |
              static_cast<uint32_t>(data[4 * i + 2]) << 16 | static_cast<uint32_t>(data[4 * i + 3]) << 24;
  }
}

template <std::size_t Words>
inline Line get_line(const VlWide<Words>& wide) {
  Line data;
  for (std::size_t i = 0; i < Words; i++) {
    uint32_t word = wide[i];
    for (int j = 0; j < 4; j++) data[4 * i + j] = static_cast<uint8_t>(word >> (8 * j));
  }
  return data;
}

}  // namespace tb
