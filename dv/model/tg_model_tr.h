// Timing recovery: NCO, Farrow interpolator, determinant detector, lock detector and elastic re-packer
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "tg_model.h"

namespace tgm {

struct TrConfig {
  int kp_shift = 6;
  int ki_shift = 3;
  int centroid_weight = 0;
  int lock_on = 32768;
  int lock_off = 16384;
};

struct TrCycleInput {
  bool valid = false;
  bool suspect = false;
  Vector x;  // NS samples at two per symbol
  Vector y;
  int mimo_centroid = 0;
  bool mimo_lock = false;
  bool restart = false;
  bool freewheel = false;
  TrConfig config;
};

// Outputs as they show after the clock edge of the cycle
struct TrCycleOutput {
  bool valid = false;
  bool suspect = false;
  Vector x;  // lanes 2m and 2m+1: symbol m and the midpoint after it
  Vector y;
  bool lock = false;
  bool overflow = false;
  bool underflow = false;
  int fill = 0;
  int32_t freq = 0;
};

// Cubic Lagrange taps in Q1.14 for a 10-bit fractional position
std::array<int64_t, 4> farrow_taps(int mu);

class TrModel {
 public:
  explicit TrModel(int ns);

  TrCycleOutput cycle(const TrCycleInput& in);

  long vectors() const { return count_; }
  long pairs_written() const { return pairs_written_; }
  long lock_rises() const { return lock_rises_; }
  long half_steps() const { return half_steps_; }
  int max_fill() const { return max_fill_; }

 private:
  struct Pair {
    Sample x, xm, y, ym;
    bool suspect = false;
  };

  struct Slots {
    std::vector<Pair> pairs;
    bool suspect = false;
  };

  // Scaled tones of one vector: in-phase parts of T_S, V_X, V_D, V_C, then their quadrature parts
  using Tones = std::array<int64_t, 8>;

  // Detector results of one vector on its way to the loop and the lock decision
  struct Stage {
    int64_t re_q = 0, im_q = 0, rot = 0;
    int64_t u0 = 0, u4 = 0;  // smoothed sum tone the vector was multiplied by, after a flip
    int64_t t4 = 0;          // quadrature part of the vector's own sum tone
    bool wrong = false;   // half-symbol test
    int64_t q = 0;        // normalized quadrature part of Q
    int64_t single = 0;   // single-period term S
    int64_t det = 0;      // q with S of three vectors before
    int64_t rot_n = 0;
    int64_t cn = 0, dn = 0;
    bool tone = false, on = false, off = false;
    int64_t pm = 0;
    int64_t as = 0, ds = 0;  // amplitude contrast and its block deviation, both >> 6
  };

  // Shifts of the normalization and of the single-period term, from one reference magnitude
  struct Norm {
    int shift = 15;
    int single = 0;
    bool started = false;
    int64_t reference = 0;  // larger of M >> 2 and the sum tone's power >> 2
  };

  int ns_;
  int nsym_;
  int levels_;
  int smooth_log2_;
  int block_log2_;
  int contrast_log2_;
  int depth_;

  // Per-vector loop
  long count_ = 0;
  int64_t pos_ = 0;
  int64_t freq_ = 0;
  int64_t freq_mean_ = 0;  // integrator mean that a loss of signal freewheels on
  Vector previous_x_, previous_y_;
  bool half_pending_ = false;
  int half_run_ = 0;
  std::map<long, Slots> slots_;
  std::map<long, Tones> tones_;
  std::map<long, Stage> stage_;
  std::map<long, int64_t> error_;
  int64_t gain_prop_ = 0, gain_integral_ = 0;  // error of vector v shifted when vector v + 26 arrives

  // Inputs from other units, registered every cycle and kept through a restart
  int centroid_in_ = 0;
  bool mimo_lock_in_ = false;
  int centroid_weight_in_ = 0;
  int lock_on_in_ = 0;
  int lock_off_in_ = 0;

  // Tone smoothers, normalization and lock detector
  std::array<int64_t, 8> smooth_{};
  std::array<int64_t, 8> before_{};
  int64_t block_re_ = 0, block_im_ = 0;
  long block_count_ = 0;
  bool block_ready_ = false;
  bool first_block_ = true;
  int64_t magnitude_ = 0;
  std::array<Norm, 2> norm_used_{};  // the shifts reach the normalization two vectors after M
  std::set<long> flip_;               // first vectors laid out after a half-symbol step
  int64_t as_ = 0, ds_ = 0, ab_ = 0;  // amplitude contrast
  bool seen_ = false;                 // contrast stood above lock-on under lock
  int64_t coherence_ = 0;
  int64_t ps_ = 0;
  bool lock_ = false;
  bool hold_ = false;
  bool released_ = false;  // seq_freewheel seen during the present hold
  int warm_ = 0;
  int run_on_ = 0;
  int run_off_ = 0;

  // Re-packer
  std::deque<Pair> fifo_;
  long cycle_ = 0;
  long window_emitted_ = 0;
  long first_output_cycle_ = -1;
  bool drop_lock_ = false;

  long pairs_written_ = 0;
  long lock_rises_ = 0;
  long half_steps_ = 0;
  int max_fill_ = 0;

  void clear();
  void register_inputs(const TrCycleInput& in);
  void process(const TrCycleInput& in, std::vector<Pair>& write);
  Slots interpolate(const TrCycleInput& in);
  Tones tones(long v) const;
  Norm normalization(int64_t tone_power) const;
};

}  // namespace tgm
