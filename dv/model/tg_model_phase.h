// Shared phase arithmetic: sine table, derotation and CORDIC angle
#pragma once

#include <cstdint>

#include "tg_model.h"

namespace tgm {

struct SinCos {
  int sin = 0;
  int cos = 0;
};

// 16-bit phase, full turn 65536
SinCos sincos16(int64_t phase);

// y * exp(-j p)
Sample derotate16(const Sample& y, int64_t phase);

struct Cordic {
  int angle = 0;    // 16-bit, full turn 65536
  int64_t mag = 0;  // about 1.647 |(x, y)|
};

Cordic cordic_atan2(int64_t x, int64_t y);

}  // namespace tgm
