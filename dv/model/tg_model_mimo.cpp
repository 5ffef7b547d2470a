#include "tg_model_mimo.h"

#include <algorithm>
#include <cstdlib>

namespace tgm {

namespace {

constexpr int kAccWidth = 24;
constexpr int kFraction = 10;
constexpr int64_t kSpike = 4044;

// Center starts at tap 7 (hxx, hxy, hyx, hyy as real and imaginary parts): the spike, the spike
// turned by 22.5 degrees, and the spike turned by 22.5 degrees about the 45 degree axis
constexpr int kStarts = 3;
constexpr int64_t kStartTaps[kStarts][4][2] = {
    {{kSpike, 0}, {0, 0}, {0, 0}, {kSpike, 0}},
    {{3736, 0}, {1548, 0}, {-1548, 0}, {3736, 0}},
    {{3736, 0}, {0, 1548}, {0, 1548}, {3736, 0}},
};
constexpr int kGearFall = 2048;
constexpr int kLockWindow = 8192;

int64_t clip(int64_t v, int width) { return saturate_symmetric(v, (int64_t(1) << (width - 1)) - 1); }

int64_t rnd(int64_t v, int shift) { return shift <= 0 ? v : round_shift(v, shift); }

int64_t negate14(int64_t v) { return v == -8192 ? 8191 : -v; }

int log2_int(int v) {
  int r = 0;
  while ((1 << r) < v) ++r;
  return r;
}

}  // namespace

MimoModel::MimoModel(int ns) : ns_(ns), nsym_(ns / 2) {
  // Every update holds at least 16 gradient symbols per polarization
  period_ = nsym_ >= 16 ? 4 : 64 / nsym_;
  // The acquisition gear spans the octaves by which the default exponents grow with NS, so the
  // acquisition step is 2^-8 per symbol at every NS
  gear_top_ = 4 + log2_int(nsym_ / 4);
  gear_floor_ = 8;

  // With four blocks per update the per-tap levels stop at a floor
  level_floor_ = nsym_ >= 16 ? 8 * (4 + log2_int(nsym_ / 4)) : 0;

  // The lock average spans 512 error samples at every NS
  average_shift_ = 9 - log2_int(nsym_ / 2);
  reset_metric();
  reset_taps();
}

MimoTap MimoModel::tap(int f, int k) const {
  return MimoTap{acc_[f][k].r >> kFraction, acc_[f][k].i >> kFraction};
}

void MimoModel::reset_taps(int start) {
  start_ = start;
  for (auto& filter : acc_)
    for (auto& t : filter) t = MimoTap{};
  for (int f = 0; f < 4; ++f)
    acc_[f][kCenterTap] = MimoTap{kStartTaps[start][f][0] << kFraction, kStartTaps[start][f][1] << kFraction};
}

int MimoModel::level_low_bound(const MimoConfig& config) const {
  return std::max(8 * config.step_min, level_floor_);
}

int MimoModel::level_high_bound(const MimoConfig& config) const {
  return std::max(8 * config.step_max, level_low_bound(config));
}

void MimoModel::reset_levels(const MimoConfig& config, int shift) {
  int level = std::max(level_low_bound(config), std::min(level_high_bound(config), 8 * shift));
  for (auto& filter : level_)
    for (auto& t : filter) t = {level, level};
  for (auto& filter : smoothed_)
    for (auto& t : filter) t = {0, 0};
  levels_ready_ = true;
}

int MimoModel::level_low() const {
  int low = 255;
  for (const auto& filter : level_)
    for (const auto& t : filter) low = std::min({low, t[0], t[1]});
  return low;
}

int MimoModel::level_high() const {
  int high = 0;
  for (const auto& filter : level_)
    for (const auto& t : filter) high = std::max({high, t[0], t[1]});
  return high;
}

void MimoModel::reset_gear() {
  gear_ = gear_top_;
  gear_count_ = 0;
}

void MimoModel::reset_metric() {
  for (auto& sum : phase_sum_) sum = (1u << (14 + average_shift_)) - 1;
  metric_sum_ = (1u << 18) - 1;
}

void MimoModel::reset_acquisition() {
  reset_gear();
  acquire_count_ = 0;
  acquired_ = false;
  settled_ = false;
}

// Fixed-step exponent with the acquisition gear, never below the floor unless sh already is
int MimoModel::step_exponent(int mu_shift) const {
  if (mu_shift - gear_ >= gear_floor_) return mu_shift - gear_;
  if (gear_floor_ < mu_shift) return gear_floor_;
  return mu_shift;
}

void MimoModel::restart() {
  levels_ready_ = false;
  relative_ = 0;
  base_ = absolute_ + 1;
  sums_.clear();
  rounded_.clear();
  ++restarts_;
}

void MimoModel::taps_reset_idle(const MimoConfig&) {
  levels_ready_ = false;
  reset_taps(0);
  reset_metric();
  lock_ = false;
  reset_acquisition();
  relative_ = 0;
  base_ = absolute_;
  sums_.clear();
  rounded_.clear();
  ++restarts_;
}

MimoModel::Block MimoModel::compute_block(long absolute, long relative, const MimoInput& before,
                                          const MimoInput& now, const MimoInput& after) const {
  Block b;
  b.relative = relative;
  b.defined = absolute >= 1;
  b.suspect = before.suspect || now.suspect || after.suspect;
  for (int p = 0; p < 2; ++p) {
    const Vector& prev = p ? before.y : before.x;
    const Vector& cur = p ? now.y : now.x;
    const Vector& next = p ? after.y : after.x;
    std::vector<Sample>& w = b.window[p];
    w.resize(ns_ + 13);
    for (int s = -7; s < ns_ + 6; ++s) {
      Sample v;
      if (s < 0) v = prev.empty() ? Sample{} : prev[ns_ + s];
      else if (s < ns_) v = cur[s];
      else v = next[s - ns_];
      w[s + 7] = v;
    }
  }

  for (int p = 0; p < 2; ++p) {
    b.out[p].resize(nsym_);
    for (int n = 0; n < nsym_; ++n) {
      int64_t ar = 0, ai = 0;
      for (int f = 2 * p; f < 2 * p + 2; ++f) {
        const std::vector<Sample>& w = b.window[f & 1];
        for (int k = 0; k < kTaps; ++k) {
          MimoTap h = tap(f, k);
          const Sample& v = w[2 * n + 7 - k + 7];
          ar += h.r * v.i - h.i * v.q;
          ai += h.r * v.q + h.i * v.i;
        }
      }
      b.out[p][n] = Sample{static_cast<int32_t>(clip(rnd(ar, 12), 12)), static_cast<int32_t>(clip(rnd(ai, 12), 12))};
    }
  }

  // Gradient lanes 4j + (u mod 4)
  b.lane = lane_offset(relative);
  return b;
}

// Error and error times output on the gradient lanes, with the settings of vector u + 8
// While acquiring, 16QAM takes the CMA radius Ra = R2 + R2/4 + R2/16 in the gradient, and the lock
// metric keeps the ring error
void MimoModel::compute_errors(Block& b, const MimoConfig& cfg, bool acquiring) const {
  for (int p = 0; p < 2; ++p) {
    for (int n = b.lane; n < nsym_; n += 4) {
      const Sample& y = b.out[p][n];
      int64_t q = int64_t(y.i) * y.i + int64_t(y.q) * y.q;
      int64_t radius = cfg.cma_r2;
      if (cfg.mode == Mode::qam16) {
        int64_t t1 = (int64_t(cfg.rde_r2[0]) + cfg.rde_r2[1]) >> 1;
        int64_t t2 = (int64_t(cfg.rde_r2[1]) + cfg.rde_r2[2]) >> 1;
        radius = (q >> 4) < t1 ? cfg.rde_r2[0] : ((q >> 4) < t2 ? cfg.rde_r2[1] : cfg.rde_r2[2]);
      }
      int64_t e = clip(rnd(16 * radius - q, 10), 12);
      b.error[p].push_back(static_cast<int>(e));
      if (cfg.mode == Mode::qam16 && acquiring) {
        int64_t middle = cfg.rde_r2[1];
        e = clip(rnd(16 * (middle + (middle >> 2) + (middle >> 4)) - q, 10), 12);
      }
      b.z[p].push_back(Sample{static_cast<int32_t>(clip(rnd(e * y.i, 9), 12)),
                              static_cast<int32_t>(clip(rnd(e * y.q, 9), 12))});
    }
  }
}

void MimoModel::accumulate_gradient(long relative, bool mucma_en) {
  if (relative < period_) return;
  auto it = blocks_.find(base_ + relative);
  if (it == blocks_.end()) return;
  const Block& b = it->second;
  auto& sum = sums_[relative / period_];

  for (int p = 0; p < 2; ++p) {
    for (int lane = 0; lane * 4 < nsym_; ++lane) {
      int n = lane * 4 + b.lane;
      Sample z = b.z[p][lane];

      // MUCMA decorrelation on the Y gradient
      if (p == 1 && mucma_en) {
        const auto& corr = corr_[relative + 4];
        int64_t gamma = gamma_[relative + 4];
        int64_t mr = 0, mi = 0;
        for (int d = -3; d <= 3; ++d) {
          const Sample& c = corr[d + 3];
          int64_t gr = clip(rnd(gamma * c.i, 9), 14);
          int64_t gi = clip(rnd(gamma * c.q, 9), 14);
          Sample xo;
          if (n + d >= nsym_) {
            xo = Sample{};
          } else if (n + d >= 0) {
            xo = b.out[0][n + d];
          } else {
            auto prev = blocks_.find(it->first - 1);
            if (prev != blocks_.end()) xo = prev->second.out[0][nsym_ + n + d];
          }
          mr += gr * xo.i + gi * xo.q;
          mi += gr * xo.q - gi * xo.i;
        }
        int64_t m_r = clip(rnd(mr, 12), 12);
        int64_t m_i = clip(rnd(mi, 12), 12);
        z = Sample{static_cast<int32_t>(clip(z.i - m_r, 12)), static_cast<int32_t>(clip(z.q - m_i, 12))};
      }

      for (int f = 2 * p; f < 2 * p + 2; ++f) {
        const std::vector<Sample>& w = b.window[f & 1];
        for (int k = 0; k < kTaps; ++k) {
          const Sample& v = w[2 * n + 7 - k + 7];
          sum[f][k].r += int64_t(z.i) * v.i + int64_t(z.q) * v.q;
          sum[f][k].i += int64_t(z.q) * v.i - int64_t(z.i) * v.q;
        }
      }
    }
  }
}

int MimoModel::compute_centroid() const {
  int64_t energy[kTaps] = {};
  for (int f = 0; f < 4; ++f) {
    for (int k = 0; k < kTaps; ++k) {
      MimoTap h = tap(f, k);
      int64_t ar = h.r >> 2, ai = h.i >> 2;
      energy[k] += ar * ar + ai * ai;
    }
  }
  int64_t num = 0, den = 0;
  for (int k = 0; k < kTaps; ++k) {
    num += (k - kCenterTap) * energy[k];
    den += energy[k];
  }
  if (den == 0) return 0;
  int64_t q = (16 * std::llabs(num)) / den;
  return static_cast<int>(num < 0 ? -q : q);
}

MimoOutput MimoModel::step(const MimoInput& in) {
  MimoOutput out;
  const MimoConfig& cfg = in.config;
  inputs_.push_back(in);
  if (inputs_.size() > 3) inputs_.pop_front();
  long a = absolute_;

  // A first lock that has not come within the window restarts the taps from the next start
  const bool retry = !in.taps_reset && !in.hold && acquire_count_ == kLockWindow && !acquired_ && !lock_;
  const bool restart_taps = in.taps_reset || retry;

  // Block a-1 with the taps as they stand
  if (a >= 1) {
    MimoInput empty;
    const MimoInput& before = inputs_.size() == 3 ? inputs_[0] : empty;
    const MimoInput& now = inputs_[inputs_.size() - 2];
    blocks_[a - 1] = compute_block(a - 1, restart_taps ? -1 : relative_ - 1, before, now, in);
  }

  // Block a-5 leaves, flagged while unlocked
  auto leaving = blocks_.find(a - 5);
  out.block = a - 5;
  if (leaving != blocks_.end()) {
    out.defined = leaving->second.defined;
    out.x = leaving->second.out[0];
    out.y = leaving->second.out[1];
    out.suspect = leaving->second.suspect || !lock_;
  } else {
    out.suspect = true;
  }

  const bool per_tap = cfg.step_min < cfg.step_max;
  const int apply_offset = period_ + (per_tap ? 19 : 17);

  // MUCMA starts from the restart rule, unless the taps are reset on the same vector
  const bool mucma_start = in.mucma_en && !mucma_before_ && !restart_taps;
  const bool y_reload = in.y_restart || mucma_start;
  mucma_before_ = in.mucma_en;

  if (restart_taps) {
    levels_ready_ = false;
    reset_taps(retry ? (start_ + 1) % kStarts : 0);
    retries_ += retry;
    reset_metric();
    lock_ = false;
    reset_acquisition();
    relative_ = 0;
    base_ = a + 1;
    sums_.clear();
    rounded_.clear();
    ++restarts_;
  } else {
    long i = relative_;
    // A lock released before the settled flag sends 16QAM back to the CMA error
    const bool acquiring = !acquired_ || (!settled_ && !lock_);
    const bool unsettled = !settled_;
    int phase = static_cast<int>(i % 16);
    if (phase == 0) centroid_next_ = compute_centroid();
    corr_[i] = in.mucma_corr;
    gamma_[i] = cfg.mucma_gamma;

    if (i >= 8) {
      auto errors = blocks_.find(base_ + i - 8);
      if (errors != blocks_.end()) compute_errors(errors->second, cfg, acquiring);
    }

    // Gradient of block i-11 with this vector's MUCMA enable
    accumulate_gradient(i - 11, in.mucma_en);

    // Lock on M as it stood, then the average. The first lock after a taps reset must come
    // within the window, and the gear steps on the lock from before this vector.
    const bool lock_before = lock_;
    const bool may_lock = acquired_ || acquire_count_ < kLockWindow;
    const uint32_t lock_level = 3u * static_cast<uint32_t>(cfg.lock_thresh);
    const uint32_t unlock_level = 3u * static_cast<uint32_t>(cfg.lock_thresh + (cfg.lock_thresh >> 2));
    if (!lock_ && metric_sum_ < lock_level) {
      if (may_lock) lock_ = true;
    } else if (lock_ && metric_sum_ >= unlock_level) {
      lock_ = false;
    }
    // Sum of the three largest phase averages, from the phases before this vector's update
    const int phase_shift = average_shift_ - 2;
    uint32_t total = 0;
    uint32_t low = 0xFFFFFFFFu;
    for (uint32_t sum : phase_sum_) {
      total += sum >> phase_shift;
      low = std::min(low, sum >> phase_shift);
    }
    if (!in.hold && acquire_count_ < kLockWindow) ++acquire_count_;
    if (lock_before) acquired_ = true;
    // Per-tap levels wait for a lock at which the gear no longer changes the step
    if (lock_before && (gear_ == 0 || cfg.mu_shift <= gear_floor_ || cfg.mode != Mode::qam16)) settled_ = true;
    if (i >= 20) {
      auto b = blocks_.find(base_ + i - 13);
      if (b != blocks_.end()) {
        int64_t power = 0;
        for (int p = 0; p < 2; ++p)
          for (int e : b->second.error[p]) power += int64_t(e) * e;
        // RDE errors are weighted by four against CMA ones
        int weight_shift = cfg.mode == Mode::qam16 ? 2 : 4;
        int64_t metric = std::min<int64_t>(65535, power >> (log2_int(nsym_ / 2) + weight_shift));
        uint32_t& phase = phase_sum_[((i - 13) % 4 + 4) % 4];
        phase = static_cast<uint32_t>(phase + metric - (phase >> phase_shift));
        block_metric_ = static_cast<int>(metric);
      }
    }
    metric_sum_ = total - low;

    // Update rounding, with the per-tap levels when they are enabled
    if (i >= 2 * period_ + 16 && (i - period_ - 16) % period_ == 0) {
      long j = (i - period_ - 16) / period_;
      auto& r = rounded_[j];
      auto& sum = sums_[j];
      const int shift = step_exponent(cfg.mu_shift);
      // Levels stay unset until the settled flag and then start from the geared step of the first
      // update that is not held. Until then a held update takes that start level.
      if (per_tap && !unsettled && !levels_ready_ && !in.hold) reset_levels(cfg, shift);
      const int fresh_level = std::max(level_low_bound(cfg), std::min(level_high_bound(cfg), 8 * shift));
      for (int f = 0; f < 4; ++f) {
        for (int k = 0; k < kTaps; ++k) {
          if (!per_tap) {
            r[f][k] = MimoTap{rnd(sum[f][k].r, shift), rnd(sum[f][k].i, shift)};
            continue;
          }
          int64_t component[2] = {sum[f][k].r, sum[f][k].i};
          int64_t delta[2];
          for (int c = 0; c < 2; ++c) {
            static const int64_t mantissa[8] = {256, 235, 215, 197, 181, 166, 152, 140};
            int level = unsettled ? 8 * shift : levels_ready_ ? level_[f][k][c] : fresh_level;
            delta[c] = rnd(component[c] * mantissa[level & 7], (level >> 3) + 8);
            if (!in.hold && !unsettled) {
              int64_t g = smoothed_[f][k][c];
              if (g != 0 && (component[c] < 0) == (g < 0)) level_[f][k][c] = std::max(level_low_bound(cfg), level - 1);
              if (g != 0 && (component[c] < 0) != (g < 0)) level_[f][k][c] = std::min(level_high_bound(cfg), level + 2);
              smoothed_[f][k][c] = g + ((component[c] - g) >> 2);
            }
          }
          r[f][k] = MimoTap{delta[0], delta[1]};
        }
      }
      sums_.erase(j);
    }

    // Acquisition gear after this vector's rounding
    if (!lock_before) {
      reset_gear();
    } else if (gear_ != 0) {
      if (gear_count_ == kGearFall - 1) --gear_;
      gear_count_ = (gear_count_ + 1) % kGearFall;
    }

    // Y restart reads the X taps before this vector's update
    std::array<std::array<MimoTap, kTaps>, 2> reload{};
    if (y_reload) {
      for (int k = 0; k < kTaps; ++k) {
        MimoTap xx = tap(0, 14 - k), xy = tap(1, 14 - k);
        reload[1][k] = MimoTap{xx.r, negate14(xx.i)};
        reload[0][k] = MimoTap{negate14(xy.r), xy.i};
      }
    }

    bool will_shift = phase == 13 && in.center_en && std::abs(centroid_) > cfg.center_thresh;
    if (i >= apply_offset + period_ && (i - apply_offset) % period_ == 0 && !will_shift) {
      long j = (i - apply_offset) / period_;
      auto r = rounded_.find(j);
      if (r != rounded_.end()) {
        if (!in.hold) {
          for (int f = 0; f < 4; ++f) {
            if (f >= 2 && y_reload) continue;
            for (int k = 0; k < kTaps; ++k) {
              int64_t nr = acc_[f][k].r + r->second[f][k].r;
              int64_t ni = acc_[f][k].i + r->second[f][k].i;
              if (saturates(nr, kAccWidth) || saturates(ni, kAccWidth)) out.tap_saturated = true;
              acc_[f][k] = MimoTap{saturate(nr, kAccWidth), saturate(ni, kAccWidth)};
            }
          }
          ++updates_;
        }
        rounded_.erase(r);
      }
    }

    if (y_reload) {
      for (int k = 0; k < kTaps; ++k) {
        acc_[2][k] = MimoTap{reload[0][k].r << kFraction, reload[0][k].i << kFraction};
        acc_[3][k] = MimoTap{reload[1][k].r << kFraction, reload[1][k].i << kFraction};
      }
    }

    // Centroid schedule and centering
    if (phase == 12) centroid_ = centroid_next_;
    bool shifted = false;
    if (phase == 13 && in.center_en && std::abs(centroid_) > cfg.center_thresh) {
      int direction = centroid_ > 0 ? 2 : -2;
      for (auto& filter : acc_) {
        std::array<MimoTap, kTaps> moved{};
        for (int k = 0; k < kTaps; ++k) {
          int from = k + direction;
          if (from >= 0 && from < kTaps) moved[k] = filter[from];
        }
        filter = moved;
      }
      shifted = true;
      ++shifts_;
    }

    if (shifted) {
      restart();
      base_ = a + 1;
    } else {
      ++relative_;
    }
  }

  // Drop state that no stage needs any more
  blocks_.erase(blocks_.begin(), blocks_.lower_bound(a - 40));
  corr_.erase(corr_.begin(), corr_.lower_bound(relative_ - 40));
  gamma_.erase(gamma_.begin(), gamma_.lower_bound(relative_ - 40));

  out.lock = lock_;
  out.centroid = centroid_;
  ++absolute_;
  return out;
}

}  // namespace tgm
