// ADC front end: deskew, DC removal, GSOP, conjugation and swap, clip count, loss of signal
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

#include "tg_model.h"

namespace tgm {

enum AdcLane { lane_xi = 0, lane_xq = 1, lane_yi = 2, lane_yq = 3 };

struct IngressConfig {
  std::array<int, 4> deskew{};
  int dc_shift = 6;
  bool gsop_en = true;
  int gsop_period = 0;
  bool conj = false;
  bool swap = false;
  int los_threshold = 0;
  int los_window = 8;
};

// NS signed 8-bit samples per lane, sample 0 oldest
struct AdcVector {
  std::array<std::vector<int>, 4> lane;
};

// GSOP matrix in Q5.10
struct GsopMatrix {
  int64_t m11 = 2048;
  int64_t m21 = 0;
  int64_t m22 = 2048;
};

struct GsopResult {
  GsopMatrix pol[2];
  bool good = false;
};

struct IngressOutput {
  long vector = 0;
  PolVector samples;  // NS samples per polarization
  bool suspect = false;
  int clip = 0;
  bool los = false;
  bool gsop_settled = false;
};

// Coefficient unit for one window, both polarizations
GsopResult gsop_coefficients(const std::array<int64_t, 3> sums[2], int ns, int period);

// Conjugation then swap, as the last stage applies them
void ingress_orient(PolVector& samples, bool conj, bool swap);

class IngressModel {
 public:
  explicit IngressModel(int ns);

  // One valid vector; the orientation uses config.conj and config.swap
  IngressOutput step(const AdcVector& in, const IngressConfig& config);

  long vectors() const { return count_; }
  long gsop_results() const { return results_; }
  long gsop_applied() const { return applied_; }
  long first_settled_vector() const { return first_settled_; }

 private:
  int ns_;
  int lanes_log2_;
  long count_ = 0;

  std::array<std::deque<int>, 4> history_;
  std::array<int64_t, 4> dc_{};

  std::array<int64_t, 3> sums_[2]{};  // SII, SQQ, SIQ
  GsopMatrix matrix_[2];
  bool settled_ = false;
  std::deque<std::pair<long, GsopResult>> pending_;  // by the vector that applies it
  long results_ = 0;
  long applied_ = 0;
  long first_settled_ = -1;

  bool los_ = false;
  int los_run_ = 0;
  bool window_los_ = false;
  bool early_los_ = false;
};

// Cycle view: outputs as they show after the clock edge of each cycle. gsop_settled rises here with
// the first vector on the output that used a GSOP matrix, and the design can show it a few cycles
// earlier, as soon as that vector reaches the matrix.
struct IngressCycleOutput {
  bool valid = false;
  IngressOutput vector;  // the vector on the output, oriented
  int clip = 0;
  bool los = false;
  bool gsop_settled = false;
};

class IngressCycleModel {
 public:
  static constexpr int kLatency = 8;
  static constexpr int kSettledLead = 4;

  explicit IngressCycleModel(int ns) : model_(ns) {}

  IngressCycleOutput cycle(bool valid, const AdcVector& in, const IngressConfig& config);

  const IngressModel& model() const { return model_; }

 private:
  struct Entry {
    long cycle = 0;  // cycle after whose edge the vector shows
    IngressOutput out;
  };

  IngressModel model_;
  long cycle_ = 0;
  std::deque<Entry> flight_;
  std::deque<Entry> los_flight_;
  bool los_ = false;
  bool settled_ = false;
};

}  // namespace tgm
