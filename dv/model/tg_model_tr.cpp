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

constexpr int kLoopDelay = 20;
constexpr int kWriteDelay = 12;
constexpr int kCentroidDelay = 17;
constexpr int kDecisionDelay = 22;
constexpr int kFrequencyDelay = 22;
constexpr int kUnderflowWindow = 1024;
constexpr int kUnderflowMinimum = 1000;

struct Channel {
  int64_t i = 0;
  int64_t q = 0;
};

// Detector channels A and B of one point
void channels(int select, const Sample& x, const Sample& y, Channel& a, Channel& b) {
  switch (select & 3) {
    case 0:
      a = {x.i, x.q};
      b = {y.i, y.q};
      break;
    case 1:
      a = {x.i, x.q};
      b = {};
      break;
    case 2:
      a = {x.i + y.i, x.q + y.q};
      b = {};
      break;
    default:
      a = {x.i - y.q, x.q + y.i};
      b = {};
      break;
  }
}

int64_t gardner(const Channel& now, const Channel& before, const Channel& midpoint) {
  return midpoint.i * (now.i - before.i) + midpoint.q * (now.q - before.q);
}

int64_t l1(const Sample& x, const Sample& y) {
  return std::llabs(x.i) + std::llabs(x.q) + std::llabs(y.i) + std::llabs(y.q);
}

// Energy of a point at 2^-10
int64_t energy(const Sample& x, const Sample& y) {
  return (int64_t(x.i) * x.i + int64_t(x.q) * x.q + int64_t(y.i) * y.i + int64_t(y.q) * y.q) >> 10;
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
    : ns_(ns), nsym_(ns / 2), levels_(log2_of(ns / 2)), block_log2_(std::max(6 - log2_of(ns / 2), 0)),
      depth_(5 * (ns / 2) / 2 + 8) {
  clear();
}

void TrModel::clear() {
  count_ = 0;
  pos_ = 0;
  freq_ = 0;
  previous_x_.assign(ns_, Sample{});
  previous_y_.assign(ns_, Sample{});
  slots_.clear();
  contrast_.clear();
  ted_.clear();
  error_.clear();
  fd_.clear();
  energy_ = Coherence{};
  level_ = Coherence{};
  ps_ = 0;
  steady_ = 0;
  metric_.clear();
  lock_ = false;
  hold_ = false;
  released_ = false;
  warm_ = 0;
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
}

TrModel::Detector TrModel::detect(long v, int select) {
  Detector d;
  const Slots& now = slots_.at(v);
  bool have_before = v > 0;
  Pair before = have_before ? slots_.at(v - 1).pairs.back() : Pair();

  int64_t sum = 0;
  for (const Pair& pair : now.pairs) {
    if (have_before) {
      Channel a, b, a0, b0, am, bm;
      channels(select, pair.x, pair.y, a, b);
      channels(select, before.x, before.y, a0, b0);
      channels(select, before.xm, before.ym, am, bm);
      sum += gardner(a, a0, am) + gardner(b, b0, bm);
    }
    before = pair;
    have_before = true;
  }
  d.ted = clamp(sum >> (levels_ + 6), -((1 << 23) - 1), (1 << 23) - 1);
  return d;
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

  // Tone contrasts and power, always on X and Y
  int64_t contrast = 0, power = 0, tone = 0;
  for (const Pair& pair : slots.pairs) {
    int64_t a = l1(pair.x, pair.y), am = l1(pair.xm, pair.ym);
    contrast += a - am;
    power += a + am;
    tone += energy(pair.x, pair.y) - energy(pair.xm, pair.ym);
  }
  contrast_[n] = contrast;
  slots_[n] = slots;

  // Detector terms and pairs of the vector twelve back
  if (n >= kWriteDelay) {
    long v = n - kWriteDelay;
    Detector d = detect(v, select_);
    ted_[v] = d.ted;

    int64_t s = clamp(d.ted, -32767, 32767);
    int64_t c = clamp(contrast_.at(v) >> levels_, -32767, 32767);
    int64_t s_before = 0, c_before = 0;
    if (v > 0) {
      s_before = clamp(ted_.at(v - 1), -32767, 32767);
      c_before = clamp(contrast_.at(v - 1) >> levels_, -32767, 32767);
    }
    fd_[v] = s * c_before - c * s_before;

    bool suspect = slots_.at(v).suspect || (v > 0 && slots_.at(v - 1).suspect) || !lock || freewheel;
    for (Pair pair : slots_.at(v).pairs) {
      pair.suspect = suspect;
      write.push_back(pair);
    }
  }

  // Loop error with the centroid term
  if (n >= kCentroidDelay) {
    long v = n - kCentroidDelay;
    int64_t centroid = mimo_lock_in_ ? (int64_t(centroid_in_) * centroid_weight_in_) * 4 : 0;
    error_[v] = clamp(ted_.at(v) + centroid, -((1 << 23) - 1), (1 << 23) - 1);
  }

  // Loop filter
  int64_t u = n >= kLoopDelay ? error_.at(n - kLoopDelay) : 0;
  int64_t prop = mute ? 0 : clamp((u * 8192) >> cfg.kp_shift, -(1 << 20), 1 << 20);
  int64_t detector = n >= kFrequencyDelay ? (fd_.at(n - kFrequencyDelay) >> 12) : 0;
  bool outward = (detector < 0 && freq_ >= 8192) || (detector >= 0 && freq_ <= -8192);
  int64_t pull = (lock || outward) ? 0 : detector;
  int64_t freq_next = freewheel ? freq_ : clamp(freq_ - (u >> cfg.ki_shift) - pull, -(1 << 14), (1 << 14) - 1);

  pos_ = pos_ + pairs * step - (int64_t(ns_) << 24) - prop;
  freq_ = freq_next;

  // Smoothed tone metric
  const bool block_start = (n & ((long(1) << block_log2_) - 1)) == 0;
  auto smooth = [&](Coherence& c, int64_t value) {
    c.qs += value - (c.qs >> 6);
    if (block_start) {
      c.ds += std::llabs(c.qb) - (c.ds >> (6 - block_log2_));
      c.qb = value;
    } else {
      c.qb += value;
    }
  };
  smooth(energy_, tone);
  smooth(level_, contrast);
  ps_ += power - (ps_ >> 6);
  metric_[n] = Metric{energy_.qs >> 6, energy_.ds >> 6, level_.qs >> 6, level_.ds >> 6, ps_ >> 12};

  // Lock decision on the metric of the vector 22 back
  if (n >= kDecisionDelay) {
    const Metric& m = metric_.at(n - kDecisionDelay);
    // The L1 tone steady, or the energy tone steady for 64 decisions in a row, to rise, and both
    // unsteady to fall
    bool power_ok = m.pm >= 16;
    bool level_on = m.qm_level * 65536 >= m.dm_level * cfg.lock_on;
    bool energy_on = m.qm_energy * 65536 >= m.dm_energy * cfg.lock_on;
    bool unsteady = m.qm_energy * 65536 < m.dm_energy * cfg.lock_off && m.qm_level * 65536 < m.dm_level * cfg.lock_off;
    steady_ = power_ok && energy_on ? std::min(steady_ + 1, 64) : 0;
    bool rise = !lock_ && warm_ >= 256 && power_ok && (level_on || steady_ == 64);
    bool fall = lock_ && (!power_ok || unsteady);
    if (fall) {
      lock_ = false;
      hold_ = true;
      warm_ = 0;
    } else {
      if (rise) {
        lock_ = true;
        hold_ = false;
        ++lock_rises_;
      }
      warm_ = std::min(warm_ + 1, 256);
    }
  }

  select_ = in.ted_select;

  // History that is no longer needed
  long keep = n - kFrequencyDelay - 2;
  slots_.erase(slots_.begin(), slots_.lower_bound(n - kWriteDelay - 1));
  contrast_.erase(contrast_.begin(), contrast_.lower_bound(n - kWriteDelay - 1));
  ted_.erase(ted_.begin(), ted_.lower_bound(keep));
  error_.erase(error_.begin(), error_.lower_bound(keep));
  fd_.erase(fd_.begin(), fd_.lower_bound(keep));
  metric_.erase(metric_.begin(), metric_.lower_bound(keep));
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
