// 2x2 butterfly equalizer with CMA/RDE block updates, MUCMA term, centering, Y restart and lock
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tg_model.h"

namespace tgm {

constexpr int kTaps = 15;
constexpr int kCenterTap = 7;
constexpr int kLags = 7;

struct MimoConfig {
  Mode mode = Mode::qpsk;
  int mu_shift = 8;
  int cma_r2 = 32768;
  int rde_r2[3] = {0, 0, 0};
  int center_thresh = 24;
  int step_min = 0;  // per-tap steps when step_min < step_max
  int step_max = 0;
  int mucma_gamma = 0;
  int lock_thresh = 0;
};

struct MimoInput {
  Vector x;
  Vector y;
  bool suspect = false;
  bool taps_reset = false;
  bool hold = false;
  bool center_en = false;
  bool y_restart = false;
  bool mucma_en = false;
  std::array<Sample, kLags> mucma_corr{};  // lag d at index d + 3, 16-bit parts
  MimoConfig config;
};

struct MimoOutput {
  long block = 0;          // absolute output block index
  bool defined = false;
  Vector x;
  Vector y;
  bool suspect = false;
  bool lock = false;
  int centroid = 0;
  bool tap_saturated = false;
};

struct MimoTap {
  int64_t r = 0;
  int64_t i = 0;
};

class MimoModel {
 public:
  explicit MimoModel(int ns);

  MimoOutput step(const MimoInput& in);

  // A cycle without a vector in which seq_taps_reset is high. The tap and control registers take
  // the command, and the datapath stays frozen.
  void taps_reset_idle(const MimoConfig& config);

  // 14-bit tap of filter f (0 hxx, 1 hxy, 2 hyx, 3 hyy)
  MimoTap tap(int f, int k) const;
  long restarts() const { return restarts_; }
  long updates() const { return updates_; }
  long shifts() const { return shifts_; }
  int gear() const { return gear_; }
  long retries() const { return retries_; }
  int start() const { return start_; }

  // Observed state: the metric M, the latest block's metric m and the extremes of the step levels
  int metric() const { return static_cast<int>(metric_sum_ / 3); }
  int block_metric() const { return block_metric_; }
  bool lock() const { return lock_; }
  int level_low() const;
  int level_high() const;

 private:
  struct Block {
    std::vector<Sample> window[2];  // s = -7 .. NS+5 at index s + 7
    Vector out[2];
    bool suspect = false;
    bool defined = false;
    long relative = -1;             // restart-relative index, -1 before the restart
    int lane = 0;                   // first gradient lane
    std::vector<int> error[2];      // per gradient lane
    std::vector<Sample> z[2];
  };

  int ns_;
  int nsym_;
  int period_;       // blocks per update
  int gear_top_;     // gear while acquiring
  int gear_floor_;   // smallest geared exponent
  int level_floor_;  // smallest per-tap step level
  std::array<std::array<MimoTap, kTaps>, 4> acc_{};
  long absolute_ = 0;
  long relative_ = 0;
  long base_ = 0;
  std::deque<MimoInput> inputs_;
  std::map<long, Block> blocks_;
  std::map<long, std::array<Sample, kLags>> corr_;
  std::map<long, int> gamma_;
  std::map<long, std::array<std::array<MimoTap, kTaps>, 4>> sums_;
  std::map<long, std::array<std::array<MimoTap, kTaps>, 4>> rounded_;
  std::array<std::array<std::array<int, 2>, kTaps>, 4> level_{};
  std::array<std::array<std::array<int64_t, 2>, kTaps>, 4> smoothed_{};
  bool levels_ready_ = false;
  int average_shift_ = 4;
  std::array<uint32_t, 4> phase_sum_{};  // average of lane phase r = u mod 4, 2^(A-2) blocks
  uint32_t metric_sum_ = (1u << 18) - 1; // three largest phases, registered one vector late
  int block_metric_ = 0;
  bool lock_ = false;
  int gear_ = 4;
  int gear_count_ = 0;
  int acquire_count_ = 0;   // adapting vectors since the taps reset, up to the lock window
  bool acquired_ = false;
  bool settled_ = false;
  int start_ = 0;           // center start of the last restart of the taps
  bool mucma_before_ = false;
  int centroid_ = 0;
  int centroid_next_ = 0;
  long restarts_ = 0;
  long updates_ = 0;
  long shifts_ = 0;
  long retries_ = 0;

  void reset_taps(int start = 0);
  void restart();
  void reset_levels(const MimoConfig& config, int shift);
  int level_low_bound(const MimoConfig& config) const;
  int level_high_bound(const MimoConfig& config) const;
  Block compute_block(long absolute, long relative, const MimoInput& before, const MimoInput& now,
                      const MimoInput& after) const;
  void compute_errors(Block& b, const MimoConfig& config, bool acquiring) const;
  void accumulate_gradient(long relative, bool mucma_en);
  int compute_centroid() const;
  int step_exponent(int mu_shift) const;
  void reset_gear();
  void reset_acquisition();
  void reset_metric();

  // First gradient lane of block u, so that every lane position is sampled alike
  static int lane_offset(long relative) { return static_cast<int>(((relative % 4) + 4) % 4); }
};

}  // namespace tgm
