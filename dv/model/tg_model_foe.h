// Frequency offset estimation: power-ratio coarse word for the pre-rotator, fourth-power fine loop and NCO rotator
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tg_model.h"

namespace tgm {

struct FoeConfig {
  Mode mode = Mode::qpsk;
  int kappa = 0;
  int coarse_avg_log2 = 2;
  int fine_shift = 8;
  int disagree_bound = 0;
};

struct FoeCycleInput {
  bool valid = false;
  bool suspect = false;
  Vector x;
  Vector y;
  bool spec_valid = false;
  uint32_t spec_pos = 0;
  uint32_t spec_neg = 0;
  bool pilot_valid = false;
  int pilot_lane_x = 0;
  int pilot_lane_y = 0;
  bool coarse_run = false;
  bool fine_en = false;
  bool freq_hold = false;
  bool restart = false;
  bool front_valid = false;  // the pre-rotator's input valid, counted by the estimator hold
  FoeConfig config;
};

struct FoeCycleOutput {
  bool valid = false;
  bool defined = false;
  long vector = 0;
  Vector x;
  Vector y;
  bool suspect = false;
  bool coarse_done = false;
  bool fine_lock = false;
  bool fine_loop_lock = false;  // the loop's own lock, not gated by fine_en
  bool disagree = false;
  uint32_t foe_freq = 0;
  int32_t coarse_word = 0;
};

// log2 with 10 fractional bits, as the coarse estimator takes it
int foe_log2(uint64_t s);

class FoeModel {
 public:
  explicit FoeModel(int ns);

  FoeCycleOutput cycle(const FoeCycleInput& in);

  long loads() const { return loads_; }
  long estimates() const { return estimates_; }
  long transfers() const { return transfers_; }
  int64_t fine_term() const { return f_fine_; }
  int64_t coarse_word() const { return word_; }

 private:
  struct Rotated {
    Vector x;
    Vector y;
    bool suspect = false;
  };

  int ns_;
  int nsym_;
  int loop_delay_;
  long cycle_ = 0;
  long count_ = 0;

  // Coarse estimator on clk
  std::deque<uint32_t> ring_pos_, ring_neg_;
  uint64_t sum_pos_ = 0, sum_neg_ = 0;
  long blocks_ = 0;
  std::map<long, int64_t> pending_estimate_;
  int64_t f_est_ = 0;
  bool coarse_done_ = false;
  bool loaded_ = false;

  // Estimator hold after a load, a restart or reset, until 64 cycles after the ninth front vector
  bool hold_ = true;
  int hold_vectors_ = 0;
  int hold_after_ = -1;

  // Loop shift as registered on the previous cycle, none before the first
  int fine_shift_ = -1;

  // Vector loop
  int64_t phi0_ = 0;
  int64_t word_ = 0;
  int64_t transfer_ = 0;
  int64_t f_fine_ = 0;
  int64_t error_ = 0;
  int64_t magnitude_ = 0;
  bool lock_ = false;
  int lock_run_ = 0;
  bool fine_seen_ = false;
  std::deque<Rotated> rotated_;
  struct Measured {
    int alpha = 0;
    bool used = false;
    bool measured = false;
  };
  std::map<long, Measured> alpha_;
  Rotated last_output_;
  bool have_last_ = false;
  bool disagree_ = false;
  long loads_ = 0;
  long estimates_ = 0;
  long transfers_ = 0;

  void start_hold();

  Measured measure(const Rotated& now, const Rotated& before, bool have_before, const FoeCycleInput& in) const;
};

struct PreRotatorInput {
  bool valid = false;
  bool suspect = false;
  Vector x;  // NS samples per polarization
  Vector y;
  int32_t word = 0;  // tg_foe's W during this cycle
  bool restart = false;
};

struct PreRotatorOutput {
  bool valid = false;
  bool suspect = false;
  Vector x;
  Vector y;
};

// Sample-rate rotator ahead of tg_cdc. Outputs are those shown after the cycle's clock edge.
class PreRotatorModel {
 public:
  static constexpr int kDelay = 6;

  explicit PreRotatorModel(int ns) : ns_(ns) {}

  PreRotatorOutput cycle(const PreRotatorInput& in);

  long vectors() const { return vectors_; }

 private:
  int ns_;
  int64_t word_ = 0;
  int64_t phase_ = 0;
  long vectors_ = 0;
  std::deque<PreRotatorOutput> pipe_;
};

}  // namespace tgm
