// Source monitor: output cross-correlation, powers, MUCMA correlations and source-loss decision
#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "tg_model.h"

namespace tgm {

struct SrcmonConfig {
  int win_log2 = 2;
  int thresh = 128;
  int count = 2;
};

struct SrcmonState {
  std::array<Sample, 7> corr{};  // lag d at index d + 3
  bool ok = true;
  bool loss = false;             // declared on this sample
};

class SrcmonModel {
 public:
  explicit SrcmonModel(int ns);

  // One in_adv with the vectors read after it; a restart clears everything and is not a sample
  SrcmonState step(const Vector& x, const Vector& y, const SrcmonConfig& config, bool restart);

  long windows() const { return windows_; }
  long hits_seen() const { return hit_windows_; }

 private:
  struct Result {
    std::array<Sample, 7> corr{};
    bool hit = false;
  };

  int ns_;
  int nsym_;
  long sample_ = 0;
  Vector prev_x_;
  Vector prev_y_;
  int window_log2_ = 0;
  long window_start_ = 8;
  std::array<int64_t, 7> c_re_{}, c_im_{};
  int64_t px_ = 0, py_ = 0;
  std::deque<std::pair<long, Result>> pending_;  // results by the sample where they act
  std::array<Sample, 7> corr_{};
  bool ok_ = true;
  int hits_ = 0;
  long windows_ = 0;
  long hit_windows_ = 0;

  void clear();
};

}  // namespace tgm
