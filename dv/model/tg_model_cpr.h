// Carrier phase recovery: fourth-power or blind phase search, lane unwrap and derotation
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "tg_model.h"

namespace tgm {

struct CprConfig {
  Mode mode = Mode::qpsk;
  int window = 10;
  int lock_thresh = 13491;
};

struct CprInput {
  Vector x;
  Vector y;
  bool suspect = false;
  bool restart = false;
};

struct CprOutput {
  long vector = 0;       // input vector that leaves
  bool defined = false;  // unwrapped from real data
  Vector x;
  Vector y;
  bool suspect = false;
  bool lock = false;
};

class CprModel {
 public:
  CprModel(int ns, const CprConfig& config);

  CprOutput step(const CprInput& in);

  // A cycle without a vector in which seq_restart is high: the control registers take it
  void restart_idle();

  int delay() const { return delay_; }
  int look_ahead() const { return look_ahead_; }

 private:
  struct VectorData {
    Vector symbol[2];
    std::vector<Sample> power[2];             // v
    std::vector<int64_t> magnitude[2];        // m
    std::vector<std::array<int, 32>> distance[2];
    bool suspect = false;
  };

  struct Estimate {
    std::vector<int> phi[2];
    bool good = false;
    bool sure = false;  // the phase-doubt test, at three quarters of the lock ratio in QPSK
  };

  int ns_;
  int nsym_;
  CprConfig config_;
  int look_ahead_;
  int levels_;
  int prefix_;
  int delay_;
  long count_ = 0;
  long restart_point_ = 0;
  bool restarting_ = false;

  std::map<long, VectorData> vectors_;
  std::map<long, Estimate> estimates_;
  std::map<long, std::vector<int>> psi_[2];
  int prev_phi_[2] = {0, 0};
  int prev_psi_[2] = {0, 0};
  long unwrapped_to_ = -1;

  bool lock_ = false;
  int run_ = 0;

  VectorData front_end(const CprInput& in) const;
  Estimate estimate(long c) const;
  void unwrap(long c);
};

}  // namespace tgm
