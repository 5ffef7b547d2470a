// Frame unit: header hunt, lock, alignment, quadrant correction and pilot check
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "tg_model.h"
#include "tg_model_framing.h"

namespace tgm {

// Quadrant number {sq, si ^ sq}, counterclockwise from ++
inline int quadrant_of(const Sample& s) {
  int si = s.i < 0;
  int sq = s.q < 0;
  return (sq << 1) | (si ^ sq);
}

inline int quadrant_of_bits(int b0, int b1) { return (b1 << 1) | (b0 ^ b1); }

// r * j^(-u), saturating negation
Sample derotate_quadrant(const Sample& s, int u);
Sample conjugate_saturating(const Sample& s);

// Differences that the hunt compares at every offset, at most
constexpr int kHuntLength = 16;

struct FrmConfig {
  int hunt_thresh = 0;
  int lock_hits = 1;
  int loss_misses = 1;
};

struct FrmInput {
  Vector x;
  Vector y;
  bool suspect = false;
  bool hunt_enable = true;
};

// State seen in the cycle after a step
struct FrmOutput {
  bool valid = false;
  bool suspect = false;
  bool header = false;
  bool last = false;
  bool slip = false;
  Vector x;
  Vector y;
  std::vector<int> x_ref;
  std::vector<int> y_ref;
  int block = 0;
  bool lock = false;
  int hypothesis = 0;
  int pilot_lane_x = 0;
  int pilot_lane_y = 0;
};

class FrmModel {
 public:
  FrmModel(int ns, const FrmConfig& config);

  FrmOutput step(const FrmInput& in);

  bool locked() const { return locked_; }
  long steps() const { return step_; }

 private:
  struct Entry {
    int o = 0;
    int k = 0;
    int cm = 0;
    int n = 0;
  };

  struct PolState {
    std::array<Entry, kBlocks> table{};
    int misses = 0;
  };

  struct LockState {
    bool locked = false;
    bool swap = false;
    bool conj = false;
    int s_a = 0;
    int delay[2] = {0, 0};
    int offset[2] = {0, 0};
  };

  struct Aligned {
    bool valid = false;
    int block = 0;
    Vector pol[2];
    int u[2] = {0, 0};
    // Offsets of the known symbol taken one symbol late (lane 1) and one symbol early
    int late[2] = {0, 0};
    int early[2] = {0, 0};
    bool suspect = false;
  };

  // Masks M(o, k) and scaled counts S(o, k, c) of one input polarization, with the best hit and
  // the best hit at offset NSYM-1 (-1 for none)
  struct Hits {
    std::vector<std::array<int, 2>> mask;
    std::vector<std::array<int, 2>> near;  // at most one known symbol wrong, for the check in lock
    std::vector<std::array<std::array<int, 2>, 2>> score;
    int best = -1;
    int best_o = 0;
    int best_k = 0;
    int last_offset = -1;
  };

  int nsym_;
  int hunt_delay_;
  FrmConfig config_;
  FrameReference reference_;
  std::array<std::vector<int>, 2> header_diff_;
  std::array<int, 2> before_step_{};
  long step_ = 0;

  std::deque<FrmInput> history_;
  std::deque<std::array<Hits, 2>> hits_;
  std::array<Hits, 2> hits_before_;
  std::array<PolState, 2> pol_;
  LockState lock_;
  bool locked_ = false;
  int hypothesis_ = 0;
  // Aligned blocks held for their known symbols, the newest first, and the offsets of the block
  // before the oldest
  static constexpr int kHold = 5;
  static constexpr int kWindow = 8;
  std::array<Aligned, kHold> pipe_{};
  std::array<int, 2> before_u_{};
  // Agreement and difference of the last kWindow - 1 pairs of neighboring offsets, newest first
  std::array<std::deque<bool>, 2> agree_{};
  std::array<std::deque<bool>, 2> differ_{};
  std::array<std::deque<bool>, 2> agree_late_{};
  std::array<std::deque<bool>, 2> agree_early_{};
  bool streaming_ = false;

  const Sample& symbol(long n, int pol) const;
  Hits hunt(int pol) const;
  void clear_pol(int pol);
  void decide(long t, bool misaligned);
  void lose();
  Aligned align(long u) const;
};

}  // namespace tgm
