#include "tg_model_phase.h"

#include <cmath>

namespace tgm {

namespace {

const int* sine_table() {
  static int table[1025];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i <= 1024; ++i) table[i] = static_cast<int>(std::lround(8191.0 * std::sin(2.0 * M_PI * i / 4096.0)));
    ready = true;
  }
  return table;
}

constexpr int64_t kAngles[12] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81};

}  // namespace

SinCos sincos16(int64_t phase) {
  const int* t = sine_table();
  int n = static_cast<int>(((phase + 8) >> 4) & 4095);
  int q = n >> 10;
  int r = n & 1023;
  switch (q) {
    case 0: return SinCos{t[r], t[1024 - r]};
    case 1: return SinCos{t[1024 - r], -t[r]};
    case 2: return SinCos{-t[r], -t[1024 - r]};
    default: return SinCos{-t[1024 - r], t[r]};
  }
}

Sample derotate16(const Sample& y, int64_t phase) {
  SinCos w = sincos16(phase);
  int64_t re = round_shift(int64_t(y.i) * w.cos + int64_t(y.q) * w.sin, 13);
  int64_t im = round_shift(int64_t(y.q) * w.cos - int64_t(y.i) * w.sin, 13);
  return saturate_sample(re, im);
}

Cordic cordic_atan2(int64_t x, int64_t y) {
  if (x == 0 && y == 0) return Cordic{};
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = int64_t(1) << 19;
  }
  for (int i = 0; i < 12; ++i) {
    int64_t dx = y >> i, dy = x >> i;
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += kAngles[i];
    } else {
      x -= dx;
      y += dy;
      z -= kAngles[i];
    }
  }
  z &= (int64_t(1) << 20) - 1;
  Cordic c;
  c.angle = static_cast<int>(((z + 8) >> 4) & 0xFFFF);
  c.mag = x;
  return c;
}

}  // namespace tgm
