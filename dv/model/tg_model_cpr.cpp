#include "tg_model_cpr.h"

#include <algorithm>

#include "tg_model_phase.h"

namespace tgm {

namespace {

// Input vectors after a reset or restart that may still be leftovers of tg_mimo and tg_foe
constexpr long kFill = 16;

int ceil_log2(int v) {
  int r = 0;
  while ((1 << r) < v) ++r;
  return r;
}

// Search rotations, round(64 cos) and round(64 sin) of the test phases
constexpr int kSearchCos[32] = {45, 47, 49, 51, 53, 55, 56, 58, 59, 60, 61, 62, 63, 63, 64, 64,
                                64, 64, 64, 63, 63, 62, 61, 60, 59, 58, 56, 55, 53, 51, 49, 47};
constexpr int kSearchSin[32] = {-45, -43, -41, -38, -36, -33, -30, -27, -24, -22, -19, -16, -12, -9, -6, -3,
                                0,   3,   6,   9,   12,  16,  19,  22,  24,  27,  30,  33,  36,  38,  41,  43};

int64_t round_saturate(int64_t x, int shift, int width) { return saturate(round_shift(x, shift), width); }

// Distance to the nearest 16QAM level on the reduced scale
int64_t level_error(int64_t x) {
  if (x >= 28) return x - 42;
  if (x >= 0) return x - 14;
  if (x >= -28) return x + 14;
  return x + 42;
}

std::array<int, 32> search_distances(const Sample& s) {
  std::array<int, 32> dist{};
  int64_t a = round_saturate(s.i, 4, 8);
  int64_t b = round_saturate(s.q, 4, 8);
  for (int t = 0; t < 32; ++t) {
    int64_t re = round_saturate(a * kSearchCos[t] + b * kSearchSin[t], 6, 9);
    int64_t im = round_saturate(b * kSearchCos[t] - a * kSearchSin[t], 6, 9);
    int64_t er = saturate(level_error(re), 5);
    int64_t ei = saturate(level_error(im), 5);
    dist[t] = static_cast<int>(round_saturate(er * er + ei * ei, 3, 6));
  }
  return dist;
}

}  // namespace

CprModel::CprModel(int ns, const CprConfig& config) : ns_(ns), nsym_(ns / 2), config_(config) {
  look_ahead_ = (15 + nsym_ - 1) / nsym_;
  levels_ = ceil_log2(nsym_);
  prefix_ = (levels_ + 1) / 2;
  delay_ = 24 + look_ahead_ + levels_ + prefix_;
}

CprModel::VectorData CprModel::front_end(const CprInput& in) const {
  VectorData d;
  d.suspect = in.suspect;
  for (int p = 0; p < 2; ++p) {
    const Vector& v = p ? in.y : in.x;
    d.symbol[p] = v;
    for (const Sample& s : v) {
      int64_t a = s.i, b = s.q;
      int64_t ur = saturate(round_shift(a * a - b * b, 11), 12);
      int64_t ui = saturate(round_shift(a * b, 10), 12);
      int64_t vr = saturate(round_shift(ur * ur - ui * ui, 7), 16);
      int64_t vi = saturate(round_shift(ur * ui, 6), 16);
      d.power[p].push_back(Sample{static_cast<int32_t>(vr), static_cast<int32_t>(vi)});
      d.magnitude[p].push_back(std::min<int64_t>(round_shift(ur * ur + ui * ui, 7), 65535));
      d.distance[p].push_back(config_.mode == Mode::qam16 ? search_distances(s) : std::array<int, 32>{});
    }
  }
  return d;
}

CprModel::Estimate CprModel::estimate(long c) const {
  Estimate e;
  const int w = config_.window;
  const bool search = config_.mode == Mode::qam16;
  bool good[2] = {false, false};
  bool sure[2] = {false, false};
  for (int p = 0; p < 2; ++p) {
    e.phi[p].resize(nsym_);

    // Terms from symbol c*NSYM - W on, zero where no vector was seen
    const long first = c * nsym_ - w;
    const int span = nsym_ + 2 * w;
    std::vector<const VectorData*> source(2 * look_ahead_ + 1, nullptr);
    for (int j = 0; j <= 2 * look_ahead_; ++j) {
      auto it = vectors_.find(c - look_ahead_ + j);
      if (it != vectors_.end()) source[j] = &it->second;
    }
    auto term = [&](int index, int64_t& vr, int64_t& vi, int64_t& m, const std::array<int, 32>** dist) {
      long h = first + index;
      long vector = h >= 0 ? h / nsym_ : (h - nsym_ + 1) / nsym_;
      const VectorData* d = source[vector - c + look_ahead_];
      if (!d) {
        vr = vi = m = 0;
        *dist = nullptr;
        return;
      }
      int lane = static_cast<int>(h - vector * nsym_);
      vr = d->power[p][lane].i;
      vi = d->power[p][lane].q;
      m = d->magnitude[p][lane];
      *dist = &d->distance[p][lane];
    };

    // Sliding window over the lanes
    int64_t sr = 0, si = 0, incoherent = 0;
    std::array<int64_t, 32> sums{};
    auto add = [&](int index, int sign) {
      int64_t vr, vi, m;
      const std::array<int, 32>* dist;
      term(index, vr, vi, m, &dist);
      sr += sign * vr;
      si += sign * vi;
      incoherent += sign * m;
      if (search && dist)
        for (int t = 0; t < 32; ++t) sums[t] += sign * (*dist)[t];
    };
    for (int index = 0; index < 2 * w + 1 && index < span; ++index) add(index, 1);

    for (int k = 0; k < nsym_; ++k) {
      if (k > 0) {
        add(k - 1, -1);
        add(k + 2 * w, 1);
      }
      if (!search) {
        Cordic angle = cordic_atan2(sr, si);
        int theta = static_cast<int>(sign_extend((angle.angle + 32768) & 0xFFFF, 16));
        e.phi[p][k] = theta >> 2;
        if (k == 0) {
          int64_t limit = int64_t(config_.lock_thresh) * incoherent;
          good[p] = angle.mag * 16384 > limit;
          sure[p] = angle.mag * 16384 > limit - (limit >> 2);
        }
      } else {
        int best = 0;
        for (int t = 1; t < 32; ++t)
          if (sums[t] < sums[best]) best = t;
        e.phi[p][k] = (best - 16) * 512;
        if (k == 0) good[p] = sure[p] = sums[best] * 16384 < int64_t(config_.lock_thresh) * sums[(best + 16) % 32];
      }
    }
  }
  e.good = good[0] && good[1];
  e.sure = sure[0] && sure[1];
  return e;
}

void CprModel::unwrap(long c) {
  const Estimate& e = estimates_.at(c);
  for (int p = 0; p < 2; ++p) {
    std::vector<int> psi(nsym_);
    for (int k = 0; k < nsym_; ++k) {
      int d = (((e.phi[p][k] - prev_phi_[p] + 8192) % 16384) + 16384) % 16384 - 8192;
      prev_psi_[p] = (prev_psi_[p] + d) & 0xFFFF;
      prev_phi_[p] = e.phi[p][k];
      psi[k] = prev_psi_[p];
    }
    psi_[p][c] = psi;
  }
}

void CprModel::restart_idle() {
  restarting_ = true;
  lock_ = false;
  run_ = 0;
  prev_phi_[0] = prev_phi_[1] = 0;
  prev_psi_[0] = prev_psi_[1] = 0;
  unwrapped_to_ = -1;
}

CprOutput CprModel::step(const CprInput& in) {
  CprOutput out;
  long n = count_;
  vectors_[n] = front_end(in);

  // Restart clears the unwrap and the lock, counted again from its falling edge
  if (in.restart) {
    restarting_ = true;
    lock_ = false;
    run_ = 0;
    prev_phi_[0] = prev_phi_[1] = 0;
    prev_psi_[0] = prev_psi_[1] = 0;
    unwrapped_to_ = -1;
  } else if (restarting_) {
    restarting_ = false;
    restart_point_ = n;
  }

  // Estimate of the centre vector whose look-ahead is complete
  long c = n - look_ahead_;
  if (c >= 0) estimates_[c] = estimate(c);

  // Lock counter, still from input vector C after the fill of tg_mimo and tg_foe
  long warm_up = kFill + 2 * look_ahead_ + levels_ + 23;
  long decided = n - look_ahead_ - levels_ - 23;
  bool frozen = in.restart || n < restart_point_ + warm_up;
  if (!frozen && decided >= 0 && estimates_.count(decided)) {
    bool good = estimates_[decided].good;
    if (good == lock_) {
      run_ = 0;
    } else if (++run_ >= 8) {
      lock_ = good;
      run_ = 0;
    }
  }

  // Output vector n - D
  long leaving = n - delay_;
  out.vector = leaving;
  long first = restart_point_ + kFill + look_ahead_ + 3;
  if (!restarting_ && leaving >= first && estimates_.count(leaving)) {
    if (unwrapped_to_ < first) {
      prev_phi_[0] = prev_phi_[1] = 0;
      prev_psi_[0] = prev_psi_[1] = 0;
      for (long v = first; v <= leaving; ++v) unwrap(v);
    } else {
      for (long v = unwrapped_to_ + 1; v <= leaving; ++v) unwrap(v);
    }
    unwrapped_to_ = leaving;
    out.defined = true;
    const VectorData& d = vectors_.at(leaving);
    for (int p = 0; p < 2; ++p) {
      Vector& dest = p ? out.y : out.x;
      for (int k = 0; k < nsym_; ++k) dest.push_back(derotate16(d.symbol[p][k], psi_[p][leaving][k]));
    }
  }
  // A failed doubt test on the centre vector or a neighbour flags the vector as well
  bool doubtful = false;
  for (long c = leaving - 1; c <= leaving + 1; ++c) {
    auto e = estimates_.find(c);
    if (e != estimates_.end() && !e->second.sure) doubtful = true;
  }
  auto it = vectors_.find(leaving);
  out.suspect = (it != vectors_.end() && (it->second.suspect || doubtful)) || !lock_;
  out.lock = lock_;

  // Trim history
  vectors_.erase(vectors_.begin(), vectors_.lower_bound(n - delay_ - 2 * look_ahead_ - 4));
  estimates_.erase(estimates_.begin(), estimates_.lower_bound(n - delay_ - 4));
  for (auto& m : psi_) m.erase(m.begin(), m.lower_bound(n - delay_ - 4));
  ++count_;
  return out;
}

}  // namespace tgm
