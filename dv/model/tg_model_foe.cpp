#include "tg_model_foe.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "tg_model_phase.h"

namespace tgm {

namespace {

int ceil_half_log2(int ns) {
  int r = 0;
  while ((1 << r) < ns) ++r;
  return (r + 1) / 2;
}

}  // namespace

int foe_log2(uint64_t s) {
  static int table[256];
  static bool ready = false;
  if (!ready) {
    for (int f = 0; f < 256; ++f) table[f] = static_cast<int>(std::lround(1024.0 * std::log2(1.0 + (f + 0.5) / 256.0)));
    ready = true;
  }
  if (s == 0) return 0;
  int e = 63;
  while (!((s >> e) & 1)) --e;
  int f = e >= 8 ? static_cast<int>((s >> (e - 8)) - 256) : static_cast<int>((s << (8 - e)) - 256);
  return 1024 * e + table[f];
}

FoeModel::FoeModel(int ns) : ns_(ns), nsym_(ns / 2) { loop_delay_ = 12 + ceil_half_log2(ns) + 12; }

void FoeModel::start_hold() {
  hold_ = true;
  hold_vectors_ = 0;
  hold_after_ = -1;
}

FoeModel::Measured FoeModel::measure(const Rotated& now, const Rotated& before, bool have_before,
                                     const FoeCycleInput& in) const {
  int64_t zr_sum = 0, zi_sum = 0;
  bool used = false;
  for (int p = 0; p < 2; ++p) {
    const Vector& v = p ? now.y : now.x;
    const Vector& prev = p ? before.y : before.x;
    int pilot_lane = p ? in.pilot_lane_y : in.pilot_lane_x;
    auto qpsk_like = [&](const Sample& s, int lane) {
      if (in.config.mode == Mode::qpsk) return true;
      int64_t power = int64_t(s.i) * s.i + int64_t(s.q) * s.q;
      if (power < 314660 || power >= 734190) return true;
      return in.pilot_valid && lane == pilot_lane;
    };
    for (int k = 0; k < nsym_; ++k) {
      Sample a = v[k];
      Sample b;
      int lane_b = k - 1;
      if (k > 0) {
        b = v[k - 1];
      } else {
        if (!have_before) continue;
        b = prev[nsym_ - 1];
        lane_b = nsym_ - 1;
      }
      if (!qpsk_like(a, k) || !qpsk_like(b, lane_b)) continue;
      int64_t zr = int64_t(a.i) * b.i + int64_t(a.q) * b.q;
      int64_t zi = int64_t(a.q) * b.i - int64_t(a.i) * b.q;
      int64_t z1r = saturate(round_shift(zr, 11), 12), z1i = saturate(round_shift(zi, 11), 12);
      int64_t z2r = saturate(round_shift(z1r * z1r - z1i * z1i, 9), 12);
      int64_t z2i = saturate(round_shift(2 * z1r * z1i, 9), 12);
      int64_t z4r = saturate(round_shift(z2r * z2r - z2i * z2i, 7), 16);
      int64_t z4i = saturate(round_shift(2 * z2r * z2i, 7), 16);
      zr_sum += z4r;
      zi_sum += z4i;
      used = true;
    }
  }
  Cordic c = cordic_atan2(zr_sum, zi_sum);
  Measured m;
  m.alpha = static_cast<int>(sign_extend(static_cast<uint64_t>(c.angle), 16));
  m.used = used;

  // In 16QAM a vector counts for the lock average only with a sum of at least 256 in magnitude,
  // which keeps out vectors whose only pairs touch the inner ring
  m.measured = used && (in.config.mode == Mode::qpsk || c.mag >= 256);
  return m;
}

FoeCycleOutput FoeModel::cycle(const FoeCycleInput& in) {
  FoeCycleOutput out;
  const FoeConfig& cfg = in.config;
  const long t = cycle_;
  const int shift = fine_shift_ < 0 ? cfg.fine_shift : fine_shift_;
  fine_shift_ = cfg.fine_shift;

  // Registered on clk from the state of this cycle
  bool disagree_next = coarse_done_ && loaded_ && !hold_ && lock_ &&
                       std::llabs(f_est_ - f_fine_) > 256 * int64_t(cfg.disagree_bound);
  bool load = false;

  // Coarse estimate that shows in this cycle's successor
  auto ready = pending_estimate_.find(t);
  bool estimate_now = ready != pending_estimate_.end();
  int64_t estimate_value = estimate_now ? ready->second : 0;
  if (estimate_now) pending_estimate_.erase(ready);

  // Vector side, on the coarse state as it stands in this cycle
  if (in.valid) {
    long n = count_;

    // Rotator
    int64_t f = f_fine_;
    Rotated r;
    r.suspect = in.suspect;
    for (int p = 0; p < 2; ++p) {
      const Vector& v = p ? in.y : in.x;
      Vector& dest = p ? r.y : r.x;
      for (int k = 0; k < nsym_; ++k) {
        int64_t theta = (phi0_ + k * f) & 0xFFFFFF;
        dest.push_back(derotate16(v[k], theta >> 8));
      }
    }
    phi0_ = (phi0_ + nsym_ * f) & 0xFFFFFF;

    // Fine measurement on the rotated vector, paired with the previous one
    alpha_[n] = measure(r, last_output_, have_last_, in);
    last_output_ = r;
    have_last_ = true;

    // Word transfer with the lock and fine term as they stood before this vector
    load = coarse_done_ && !loaded_ && !in.freq_hold;
    bool first_fine = in.fine_en && !fine_seen_;
    if (in.fine_en && !in.freq_hold && n >= 32 && lock_ && !load && !first_fine) {
      word_ = std::max<int64_t>(-(1 << 22), std::min<int64_t>((1 << 22) - 1, word_ + transfer_));
      ++transfers_;
    }
    transfer_ = std::llabs(f_fine_) >= (1 << 18) ? round_shift(f_fine_, shift + 7) : 0;

    // Loop and lock
    if (!in.fine_en) {
      lock_ = false;
      lock_run_ = 0;
      fine_seen_ = false;
    } else if (!in.freq_hold) {
      bool rising = !fine_seen_;
      int64_t distance = std::llabs(error_);
      if (rising) {
        lock_ = false;
        lock_run_ = 0;
      } else if (distance >= (1 << 19) || magnitude_ >= 3 * (1 << 20)) {
        lock_ = false;
        lock_run_ = 0;
      } else if (distance < (1 << 18) && magnitude_ < (1 << 21)) {
        if (!lock_ && ++lock_run_ >= 64) lock_ = true;
      } else if (!lock_) {
        lock_run_ = 0;
      }
      if (n >= 32) {
        auto a = alpha_.find(n - loop_delay_);
        Measured measured = a != alpha_.end() ? a->second : Measured();
        int64_t alpha = measured.alpha;
        int64_t step = round_shift(64 * alpha, shift);
        f_fine_ = std::max<int64_t>(-(1 << 21), std::min<int64_t>(1 << 21, f_fine_ + step));
        error_ = error_ + alpha - (error_ >> 8);
        if (measured.measured) magnitude_ = magnitude_ + std::llabs(alpha) - (magnitude_ >> 8);
      }
      if (rising) {
        error_ = 1 << 20;
        magnitude_ = 1 << 22;
      }
      fine_seen_ = true;
    }
    // A small estimate starts the fine term and leaves the word alone
    if (load) {
      if (std::llabs(f_est_) >= (1 << 18)) {
        word_ = std::max<int64_t>(-(1 << 22), std::min<int64_t>((1 << 22) - 1, word_ + f_est_));
        f_fine_ = 0;
      } else {
        f_fine_ = f_est_;
      }
      error_ = 1 << 20;
      magnitude_ = 1 << 22;
      lock_ = false;
      lock_run_ = 0;
      loaded_ = true;
      ++loads_;
    }

    rotated_.push_back(r);
    if (rotated_.size() > 5) rotated_.pop_front();
    out.valid = true;
    out.vector = n - 4;
    if (rotated_.size() == 5) {
      out.defined = true;
      out.x = rotated_.front().x;
      out.y = rotated_.front().y;
      out.suspect = rotated_.front().suspect;
    } else {
      out.suspect = true;
    }
    out.suspect = out.suspect || (in.fine_en && !lock_);
    alpha_.erase(alpha_.begin(), alpha_.lower_bound(n - loop_delay_ - 4));
    ++count_;
  }

  // Coarse estimator on clk. The hold clears it as a low coarse_run does, but keeps the load flag
  // so that a run still loads only once.
  if (!in.coarse_run || hold_) {
    ring_pos_.clear();
    ring_neg_.clear();
    sum_pos_ = sum_neg_ = 0;
    blocks_ = 0;
    coarse_done_ = false;
    if (!in.coarse_run) loaded_ = false;
    pending_estimate_.clear();
  } else {
    if (estimate_now) {
      f_est_ = estimate_value;
      coarse_done_ = true;
      ++estimates_;
    }
    if (in.spec_valid) {
      int m = std::min(cfg.coarse_avg_log2, 6);
      size_t window = size_t(1) << m;
      ring_pos_.push_back(in.spec_pos);
      ring_neg_.push_back(in.spec_neg);
      sum_pos_ += in.spec_pos;
      sum_neg_ += in.spec_neg;
      if (ring_pos_.size() > window) {
        sum_pos_ -= ring_pos_.front();
        sum_neg_ -= ring_neg_.front();
        ring_pos_.pop_front();
        ring_neg_.pop_front();
      }
      ++blocks_;
      if (blocks_ >= static_cast<long>(window)) {
        int64_t d = int64_t(foe_log2(sum_pos_)) - foe_log2(sum_neg_);
        int64_t e = round_shift(int64_t(cfg.kappa) * d, 3);
        e = std::max<int64_t>(-(1 << 22), std::min<int64_t>((1 << 22) - 1, e));
        pending_estimate_[t + 7] = e;
      }
    }
  }

  // Hold count: front vectors from the cycle after the start, then 64 cycles past the ninth
  if (hold_ && !load && !in.restart) {
    if (hold_after_ >= 0) {
      ++hold_after_;
    } else if (in.front_valid && ++hold_vectors_ == 9) {
      hold_after_ = 0;
    }
    if (hold_after_ >= 64) hold_ = false;
  }
  if (load || in.restart) start_hold();
  if (in.restart) word_ = 0;

  disagree_ = disagree_next;

  out.coarse_done = coarse_done_;
  out.fine_lock = lock_;
  out.fine_loop_lock = lock_;
  out.disagree = disagree_;
  out.foe_freq = (static_cast<uint32_t>((word_ >> 8) & 0xFFFF) << 16) | static_cast<uint32_t>((f_fine_ >> 8) & 0xFFFF);
  out.coarse_word = static_cast<int32_t>(word_);
  ++cycle_;
  return out;
}

PreRotatorOutput PreRotatorModel::cycle(const PreRotatorInput& in) {
  PreRotatorOutput stage;
  if (in.valid) {
    stage.valid = true;
    stage.suspect = in.suspect;
    for (int p = 0; p < 2; ++p) {
      const Vector& v = p ? in.y : in.x;
      Vector& dest = p ? stage.y : stage.x;
      for (int k = 0; k < ns_; ++k) {
        int64_t theta = (phase_ + k * word_) & 0x1FFFFFF;
        dest.push_back(derotate16(v[k], theta >> 9));
      }
    }
    phase_ = (phase_ + ns_ * word_) & 0x1FFFFFF;
    ++vectors_;
  }
  if (in.restart) phase_ = 0;
  word_ = in.word;

  pipe_.push_back(stage);
  if (static_cast<int>(pipe_.size()) > kDelay) pipe_.pop_front();
  return static_cast<int>(pipe_.size()) == kDelay ? pipe_.front() : PreRotatorOutput();
}

}  // namespace tgm
