#include "tg_model_tr.h"

#include <algorithm>
#include <cstdlib>

namespace tgm {

namespace {

int log2_of(int v) {
  int r = 0;
  while ((1 << r) < v) ++r;
  return r;
}

int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }

// Vector delays of the specification: pairs written, detector stages, loop and lock decision
constexpr int kWriteDelay = 12;
constexpr int kSmoothStage = 20;
constexpr int kNormalizeStage = 24;
constexpr int kRotationDelay = 26;
constexpr int kGainStage = 26;
constexpr int kLockProductStage = 26;
constexpr int kDecisionDelay = 28;
constexpr int kPowerDelay = 23;
constexpr int kHalfStage = 25;
constexpr int kHalfDecisionDelay = 26;
constexpr int kLockRun = 48;
// Smoothed block magnitude of Q below which no clock tone is taken to be present
constexpr int64_t kToneFloor = int64_t(1) << 20;
constexpr int kConfirmRun = 8;
constexpr int kFreqMeanShift = 10;
constexpr int kContrastDelay = 23;
constexpr int kSinglePeriodDelay = 3;
constexpr int kTonePowerShift = 2;
constexpr int kHalfRun = 64;
constexpr int kUnderflowWindow = 1024;
constexpr int kUnderflowMinimum = 1000;
constexpr int64_t kSample = int64_t(1) << 24;

// L1 amplitude of a symbol and its midpoint
int64_t l1(const Sample& x, const Sample& y) {
  return std::llabs(x.i) + std::llabs(x.q) + std::llabs(y.i) + std::llabs(y.q);
}

// Contrast of a symbol against its midpoint in L1 amplitude
int64_t contrast(const Sample& symbol, const Sample& midpoint) {
  return std::llabs(symbol.i) + std::llabs(symbol.q) - std::llabs(midpoint.i) - std::llabs(midpoint.q);
}

int msb(int64_t x) {
  int r = -1;
  while (x > 0) {
    x >>= 1;
    ++r;
  }
  return r;
}

}  // namespace

std::array<int64_t, 4> farrow_taps(int mu) {
  int64_t m = mu & 1023;
  int64_t a = m << 10;
  int64_t b = m * m;
  int64_t c = (b >> 10) * m;
  int64_t n[4] = {-c + 3 * b - 2 * a, 3 * c - 6 * b - 3 * a + 6 * (int64_t(1) << 20), -3 * c + 3 * b + 6 * a, c - a};
  std::array<int64_t, 4> h;
  for (int k = 0; k < 4; ++k) h[k] = (n[k] * 43691 + (int64_t(1) << 23)) >> 24;
  return h;
}

TrModel::TrModel(int ns)
    : ns_(ns), nsym_(ns / 2), levels_(log2_of(ns / 2)), smooth_log2_(std::max(8 - log2_of(ns / 2), 2)),
      block_log2_(std::max(6 - log2_of(ns / 2), 1)), contrast_log2_(std::max(6 - log2_of(ns / 2), 0)),
      depth_(5 * (ns / 2) / 2 + 8) {
  clear();
}

void TrModel::clear() {
  count_ = 0;
  pos_ = 0;
  freq_ = 0;
  freq_mean_ = 0;
  half_pending_ = false;
  half_run_ = 0;
  gain_prop_ = gain_integral_ = 0;
  previous_x_.assign(ns_, Sample{});
  previous_y_.assign(ns_, Sample{});
  slots_.clear();
  tones_.clear();
  stage_.clear();
  error_.clear();
  smooth_.fill(0);
  before_.fill(0);
  block_re_ = block_im_ = 0;
  block_count_ = 0;
  block_ready_ = false;
  first_block_ = true;
  magnitude_ = 0;
  norm_used_ = {Norm(), Norm()};
  flip_.clear();
  as_ = ds_ = ab_ = 0;
  seen_ = false;
  coherence_ = 0;
  ps_ = 0;
  lock_ = false;
  hold_ = false;
  released_ = false;
  warm_ = 0;
  run_on_ = 0;
  run_off_ = 0;
  fifo_.clear();
  cycle_ = 0;
  window_emitted_ = 0;
  first_output_cycle_ = -1;
  drop_lock_ = false;
}

TrModel::Slots TrModel::interpolate(const TrCycleInput& in) {
  Slots slots;
  slots.suspect = in.suspect;
  const int64_t step = (int64_t(1) << 25) + freq_;
  const int64_t window = int64_t(ns_) << 24;

  std::vector<Sample> buffer_x(previous_x_), buffer_y(previous_y_);
  buffer_x.insert(buffer_x.end(), in.x.begin(), in.x.end());
  buffer_y.insert(buffer_y.end(), in.y.begin(), in.y.end());

  auto point = [&](const std::vector<Sample>& buffer, int base, const std::array<int64_t, 4>& h) {
    int64_t re = 0, im = 0;
    for (int k = 0; k < 4; ++k) {
      re += int64_t(buffer[base - 1 + k].i) * h[k];
      im += int64_t(buffer[base - 1 + k].q) * h[k];
    }
    return Sample{static_cast<int32_t>(clamp((re + (1 << 13)) >> 14, -2048, 2047)),
                  static_cast<int32_t>(clamp((im + (1 << 13)) >> 14, -2048, 2047))};
  };

  for (int i = 0; i <= nsym_; ++i) {
    int64_t p = pos_ + i * step;
    if (p >= window) break;
    int base = ns_ - 4 + static_cast<int>(p >> 24);
    std::array<int64_t, 4> h = farrow_taps(static_cast<int>((p >> 14) & 1023));
    Pair pair;
    pair.x = point(buffer_x, base, h);
    pair.xm = point(buffer_x, base + 1, h);
    pair.y = point(buffer_y, base, h);
    pair.ym = point(buffer_y, base + 1, h);
    slots.pairs.push_back(pair);
  }

  previous_x_ = in.x;
  previous_y_ = in.y;
  return slots;
}

void TrModel::register_inputs(const TrCycleInput& in) {
  centroid_in_ = in.mimo_centroid;
  mimo_lock_in_ = in.mimo_lock;
  centroid_weight_in_ = in.config.centroid_weight;
  lock_on_in_ = in.config.lock_on;
  lock_off_in_ = in.config.lock_off;
}

// Clock tones of the 2x2 matrix from the slots of vector v and the last slot of vector v - 1
TrModel::Tones TrModel::tones(long v) const {
  std::array<int64_t, 8> sum{};
  bool have_before = v > 0;
  Pair before = have_before ? slots_.at(v - 1).pairs.back() : Pair();
  for (const Pair& pair : slots_.at(v).pairs) {
    const Sample &sx = pair.x, &sy = pair.y, &mx = pair.xm, &my = pair.ym;
    int64_t px = int64_t(sx.i) * sx.i + int64_t(sx.q) * sx.q - int64_t(mx.i) * mx.i - int64_t(mx.q) * mx.q;
    int64_t py = int64_t(sy.i) * sy.i + int64_t(sy.q) * sy.q - int64_t(my.i) * my.i - int64_t(my.q) * my.q;
    int64_t pr = 2 * ((int64_t(sx.i) * sy.i + int64_t(sx.q) * sy.q) - (int64_t(mx.i) * my.i + int64_t(mx.q) * my.q));
    int64_t pi = 2 * ((int64_t(sx.q) * sy.i - int64_t(sx.i) * sy.q) - (int64_t(mx.q) * my.i - int64_t(mx.i) * my.q));
    sum[0] += px + py;
    sum[1] += px - py;
    sum[2] += pr;
    sum[3] += pi;
    if (have_before) {
      const Sample &px0 = before.xm, &py0 = before.ym;
      int64_t dxi = sx.i - before.x.i, dxq = sx.q - before.x.q;
      int64_t dyi = sy.i - before.y.i, dyq = sy.q - before.y.q;
      int64_t gx = px0.i * dxi + px0.q * dxq;
      int64_t gy = py0.i * dyi + py0.q * dyq;
      int64_t gr = px0.i * dyi + px0.q * dyq + py0.i * dxi + py0.q * dxq;
      int64_t gi = px0.q * dyi - px0.i * dyq + py0.i * dxq - py0.q * dxi;
      sum[4] += gx + gy;
      sum[5] += gx - gy;
      sum[6] += gr;
      sum[7] += gi;
    }
    before = pair;
    have_before = true;
  }
  Tones t;
  for (int k = 0; k < 8; ++k) t[k] = clamp(sum[k] >> (levels_ + 4), -32767, 32767);
  return t;
}

// Normalization shift and single-period shift from the smoothed block magnitude, or from the
// sum tone's power where the determinant has vanished
TrModel::Norm TrModel::normalization(int64_t tone_power) const {
  Norm norm;
  if (first_block_) return norm;
  norm.reference = std::max(magnitude_ >> 2, tone_power >> kTonePowerShift);
  const int top = msb(norm.reference);
  norm.shift = std::min(std::max(top - 8, 0), 31);
  norm.single = std::max(top, 0) / 2 + 2;
  norm.started = true;
  return norm;
}

void TrModel::process(const TrCycleInput& in, std::vector<Pair>& write) {
  const TrConfig& cfg = in.config;
  const long n = count_;
  const bool lock = lock_;
  const bool freewheel = in.freewheel || hold_;
  const bool mute = in.freewheel || (hold_ && !released_);
  released_ = hold_ && (released_ || in.freewheel);

  // NCO and interpolator
  const int64_t step = (int64_t(1) << 25) + freq_;
  Slots slots = interpolate(in);
  const int64_t pairs = static_cast<int64_t>(slots.pairs.size());
  slots_[n] = slots;
  tones_[n] = tones(n);

  // Power, always on X and Y
  int64_t power = 0;
  for (const Pair& pair : slots.pairs) power += l1(pair.x, pair.y) + l1(pair.xm, pair.ym);
  ps_ += power - (ps_ >> 6);
  stage_[n].pm = ps_ >> 12;

  // Amplitude contrast, on every vector and under freewheel too
  int64_t amplitude = 0;
  for (const Pair& pair : slots.pairs) amplitude += contrast(pair.x, pair.xm) + contrast(pair.y, pair.ym);
  as_ += amplitude - (as_ >> 6);
  if (n % (long(1) << contrast_log2_) == 0) {
    ds_ += std::llabs(ab_) - (ds_ >> (6 - contrast_log2_));
    ab_ = amplitude;
  } else {
    ab_ += amplitude;
  }
  stage_[n].as = as_ >> 6;
  stage_[n].ds = ds_ >> 6;

  // Pairs of the vector twelve back
  if (n >= kWriteDelay) {
    long v = n - kWriteDelay;
    bool suspect = slots_.at(v).suspect || (v > 0 && slots_.at(v - 1).suspect) || !lock || freewheel;
    for (Pair pair : slots_.at(v).pairs) {
      pair.suspect = suspect;
      write.push_back(pair);
    }
  }

  // Determinant and rotation term against the smoothed tones, which hold through a freewheel
  if (n >= kSmoothStage) {
    long v = n - kSmoothStage;
    const Tones& t = tones_.at(v);
    static const int sign[4] = {1, -1, -1, -1};
    Stage& st = stage_[v];
    std::array<int64_t, 8> reference;
    for (int k = 0; k < 8; ++k) reference[k] = before_[k] >> smooth_log2_;

    // The first vector after a half-symbol step turns against its smoothers, so they are negated
    if (flip_.count(v)) {
      for (int k = 0; k < 8; ++k) {
        reference[k] = std::min<int64_t>(-reference[k], 32767);
        smooth_[k] = -smooth_[k];
      }
    }
    for (int k = 0; k < 4; ++k) {
      int64_t ui = reference[k], uq = reference[k + 4];
      st.re_q += sign[k] * (t[k] * ui - t[k + 4] * uq);
      st.im_q += sign[k] * (t[k] * uq + t[k + 4] * ui);
      st.rot += t[k + 4] * ui - t[k] * uq;
    }
    st.u0 = reference[0];
    st.u4 = reference[4];
    st.t4 = t[4];
    if (!in.freewheel) {
      for (int k = 0; k < 8; ++k) {
        before_[k] = smooth_[k];
        smooth_[k] = smooth_[k] - (smooth_[k] >> smooth_log2_) + t[k];
      }
    }
  }

  // Normalization, block magnitude and the lock ratio
  const int64_t magnitude_before = magnitude_;
  if (n >= kNormalizeStage) {
    long v = n - kNormalizeStage;
    Stage& st = stage_.at(v);
    const Norm norm = norm_used_[0];
    const int s = norm.shift;
    st.q = clamp(st.im_q >> s, -32767, 32767);
    const int64_t r = clamp(st.re_q >> s, -32767, 32767);
    st.rot_n = clamp(st.rot >> s, -32767, 32767);
    // A completed block reaches M in the next vector, freewheel or not
    if (block_ready_) {
      int64_t b = (std::llabs(block_re_) + std::llabs(block_im_)) >> block_log2_;
      magnitude_ = first_block_ ? 4 * b : magnitude_ - (magnitude_ >> 2) + b;
      first_block_ = false;
      block_ready_ = false;
      block_re_ = block_im_ = 0;
    }
    if (!in.freewheel) {
      block_re_ += st.re_q;
      block_im_ += st.im_q;
      block_ready_ = ++block_count_ % (long(1) << block_log2_) == 0;
      coherence_ = coherence_ - (coherence_ >> 6) + st.re_q;
    }
    norm_used_[0] = norm_used_[1];
    norm_used_[1] = normalization(st.u0 * st.u0 + st.u4 * st.u4);
    st.cn = clamp((coherence_ >> 6) >> s, -32767, 32767);
    st.dn = std::min<int64_t>((magnitude_ >> 2) >> s, 1023);
    st.tone = (magnitude_ >> 2) >= kToneFloor;

    // Single-period term of the sum tone, joining the determinant three vectors later. Its level,
    // shift and start come from M one vector later than the shift of q, so a block completed by
    // vector v first reaches S of vector v + 2.
    const Norm& later = norm_used_[0];
    const int64_t level = std::min<int64_t>(later.reference >> s, 1023);
    const int64_t single = level * st.t4 + st.q * st.u0 - r * st.u4;
    st.single = later.started ? single >> later.single : 0;
    const int64_t earlier = v >= kSinglePeriodDelay ? stage_.at(v - kSinglePeriodDelay).single : 0;
    st.det = clamp(st.q + earlier, -32767, 32767);

    int64_t centroid = mimo_lock_in_ ? (int64_t(centroid_in_) * centroid_weight_in_) * 4 : 0;
    error_[v] = clamp(st.det + centroid, -((1 << 23) - 1), (1 << 23) - 1);
  }

  // Half-symbol test with the block magnitude as it is when this vector arrives, before the block
  // that the vector before completed reaches it
  if (n >= kHalfStage) {
    Stage& st = stage_.at(n - kHalfStage);
    st.wrong = st.u0 < 0 && st.u0 * st.u0 >= ((magnitude_before >> 2) >> 2);
  }

  // Lock thresholds as they were in the cycle before vector v + 26 arrives
  if (n >= kLockProductStage) {
    Stage& st = stage_.at(n - kLockProductStage);
    st.on = st.tone && st.cn * 65536 >= st.dn * lock_on_in_;
    st.off = !st.tone || st.cn * 65536 < st.dn * lock_off_in_;
  }

  // Loop filter, on the gain shifts applied one vector before
  int64_t prop = mute ? 0 : gain_prop_;
  int64_t integral = gain_integral_;
  int64_t u = n >= kGainStage ? error_.at(n - kGainStage) : 0;
  gain_prop_ = clamp((u * 8192) >> cfg.kp_shift, -(1 << 20), 1 << 20);
  gain_integral_ = u >> cfg.ki_shift;
  int64_t rotation = n >= kRotationDelay ? stage_.at(n - kRotationDelay).rot_n >> std::max(12 - 2 * levels_, 0) : 0;
  bool outward = (rotation < 0 && freq_ >= 8192) || (rotation >= 0 && freq_ <= -8192);
  int64_t pull = (lock || outward) ? 0 : rotation;
  int64_t freq_next = freewheel ? clamp(freq_mean_ >> kFreqMeanShift, -(1 << 14), (1 << 14) - 1)
                                : clamp(freq_ - integral - pull, -(1 << 14), (1 << 14) - 1);
  // From NS = 64 on the mean takes the proportional step per symbol as well
  const int64_t prop_per_symbol = levels_ >= 5 ? prop >> levels_ : 0;
  if (!freewheel) freq_mean_ += freq_ - prop_per_symbol - (freq_mean_ >> kFreqMeanShift);

  // The half-symbol step of the previous vector's decision moves the new position by one sample
  pos_ = pos_ + pairs * step - (int64_t(ns_) << 24) - prop;
  if (half_pending_) {
    pos_ += pos_ >= kSample ? -kSample : kSample;
    half_pending_ = false;
    flip_.insert(n + 1);
    ++half_steps_;
  }
  freq_ = freq_next;

  // Lock decision on runs of the ratio of the vector 28 back and on the power of the vector 23 back.
  // While the equalizer is not locked, a run of wrong half-symbol tests steps the NCO at the next
  // update. The document does not say which vector's test a decision counts, and the design counts
  // that of the vector 26 back.
  if (n >= kDecisionDelay) {
    const Stage& st = stage_.at(n - kDecisionDelay);
    bool power_ok = stage_.at(n - kPowerDelay).pm >= 16;
    if (lock_ && !mimo_lock_in_ && stage_.at(n - kHalfDecisionDelay).wrong) {
      if (++half_run_ == kHalfRun) {
        half_pending_ = true;
        half_run_ = 0;
      }
    } else {
      half_run_ = 0;
    }
    run_on_ = st.on ? std::min(run_on_ + 1, kLockRun) : 0;
    run_off_ = st.off ? std::min(run_off_ + 1, kLockRun) : 0;
    bool rise = !lock_ && warm_ >= 256 && power_ok && run_on_ == kLockRun;
    // Once the amplitude contrast has stood above the lock-on level under lock, a short run confirms a loss
    const Stage& contrast_stage = stage_.at(n - kContrastDelay);
    const bool contrast_on = contrast_stage.as * 65536 >= contrast_stage.ds * cfg.lock_on;
    const bool contrast_off = contrast_stage.as * 65536 < contrast_stage.ds * cfg.lock_off;
    const int run = seen_ ? kConfirmRun : kLockRun;
    bool fall = lock_ && (!power_ok || (run_off_ >= run && contrast_off) || in.freewheel);
    if (fall) {
      lock_ = false;
      hold_ = true;
      warm_ = 0;
      seen_ = false;
    } else {
      if (lock_ && contrast_on) seen_ = true;
      if (rise) {
        lock_ = true;
        hold_ = false;
        ++lock_rises_;
      }
      warm_ = in.freewheel ? 0 : std::min(warm_ + 1, 256);
    }
  }

  // History that is no longer needed
  long keep = n - kDecisionDelay - 2;
  slots_.erase(slots_.begin(), slots_.lower_bound(n - kWriteDelay - 1));
  tones_.erase(tones_.begin(), tones_.lower_bound(n - kSmoothStage - 1));
  flip_.erase(flip_.begin(), flip_.lower_bound(n - kSmoothStage - 1));
  error_.erase(error_.begin(), error_.lower_bound(keep));
  stage_.erase(stage_.begin(), stage_.lower_bound(keep));
  ++count_;
}

TrCycleOutput TrModel::cycle(const TrCycleInput& in) {
  TrCycleOutput out;
  if (in.restart) {
    clear();
    register_inputs(in);
    out.fill = 0;
    return out;
  }

  std::vector<Pair> write;
  if (in.valid) process(in, write);
  register_inputs(in);

  // An error pulse of the previous cycle drops the lock at the end of this one
  if (drop_lock_) {
    lock_ = false;
    hold_ = true;
    warm_ = 0;
    seen_ = false;
    drop_lock_ = false;
  }

  // Read side on the fill at the start of the cycle
  const int fill = static_cast<int>(fifo_.size());
  const bool read = fill >= nsym_;
  if (read) {
    out.valid = true;
    out.x.resize(ns_);
    out.y.resize(ns_);
    for (int m = 0; m < nsym_; ++m) {
      const Pair& pair = fifo_.front();
      out.x[2 * m] = pair.x;
      out.x[2 * m + 1] = pair.xm;
      out.y[2 * m] = pair.y;
      out.y[2 * m + 1] = pair.ym;
      out.suspect = out.suspect || pair.suspect;
      fifo_.pop_front();
    }
    if (first_output_cycle_ < 0) first_output_cycle_ = cycle_;
    ++window_emitted_;
  }

  // Write side, dropping what does not fit
  for (const Pair& pair : write) {
    if (static_cast<int>(fifo_.size()) < depth_) {
      fifo_.push_back(pair);
      ++pairs_written_;
    } else {
      out.overflow = true;
    }
  }

  // Output-rate window
  if ((cycle_ + 1) % kUnderflowWindow == 0) {
    long window = cycle_ / kUnderflowWindow;
    bool counted = first_output_cycle_ >= 0 && first_output_cycle_ / kUnderflowWindow < window;
    if (counted && window_emitted_ < kUnderflowMinimum) out.underflow = true;
    window_emitted_ = 0;
  }
  if (out.overflow || out.underflow) drop_lock_ = true;

  out.fill = static_cast<int>(fifo_.size());
  max_fill_ = std::max(max_fill_, out.fill);
  out.lock = lock_;
  out.freq = static_cast<int32_t>(freq_);
  ++cycle_;
  return out;
}

}  // namespace tgm
