// Timing recovery: NCO, Farrow interpolator, Gardner loop, lock detector and elastic re-packer
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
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
  int ted_select = 0;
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

  struct Detector {
    int64_t ted = 0;
  };

  int ns_;
  int nsym_;
  int levels_;
  int block_log2_;
  int depth_;

  // Per-vector loop
  long count_ = 0;
  int64_t pos_ = 0;
  int64_t freq_ = 0;
  Vector previous_x_, previous_y_;
  std::map<long, Slots> slots_;
  std::map<long, int64_t> contrast_;
  std::map<long, int64_t> ted_;
  std::map<long, int64_t> error_;
  std::map<long, int64_t> fd_;
  bool have_last_slot_ = false;
  Pair last_slot_;
  int select_ = 0;  // detector select as it stood at the previous vector

  // Inputs from other units, registered every cycle and kept through a restart
  int centroid_in_ = 0;
  bool mimo_lock_in_ = false;
  int centroid_weight_in_ = 0;

  // Lock detector
  // Steadiness of one tone contrast
  struct Coherence {
    int64_t qs = 0, ds = 0, qb = 0;
  };
  Coherence energy_, level_;
  int64_t ps_ = 0;
  struct Metric {
    int64_t qm_energy = 0, dm_energy = 0, qm_level = 0, dm_level = 0, pm = 0;
  };
  std::map<long, Metric> metric_;
  bool lock_ = false;
  bool hold_ = false;
  bool released_ = false;  // seq_freewheel seen during the present hold
  int warm_ = 0;
  int steady_ = 0;

  // Re-packer
  std::deque<Pair> fifo_;
  long cycle_ = 0;
  long window_emitted_ = 0;
  long first_output_cycle_ = -1;
  bool drop_lock_ = false;

  long pairs_written_ = 0;
  long lock_rises_ = 0;
  int max_fill_ = 0;

  void clear();
  void register_inputs(const TrCycleInput& in);
  void process(const TrCycleInput& in, std::vector<Pair>& write);
  Slots interpolate(const TrCycleInput& in);
  Detector detect(long v, int select);
};

}  // namespace tgm
