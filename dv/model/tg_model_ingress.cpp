#include "tg_model_ingress.h"

#include <algorithm>
#include <cmath>
#include <utility>

namespace tgm {

namespace {

int log2_of(int v) {
  int r = 0;
  while ((1 << r) < v) ++r;
  return r;
}

int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }

// Shift left for positive amounts, arithmetic right for negative ones
int64_t shift_by(int64_t x, int amount) { return amount >= 0 ? x * (int64_t(1) << amount) : (x >> -amount); }

struct Normalized {
  int zz = 0;
  int64_t mant = 0;
  int64_t y = 0;
};

Normalized inverse_sqrt(int64_t v) {
  static int64_t table[64];
  static bool ready = false;
  if (!ready) {
    for (int i = 16; i < 64; ++i) table[i] = std::llround(65536.0 / std::sqrt((i + 0.5) / 64.0));
    ready = true;
  }
  Normalized n;
  int length = 0;
  while (length < 50 && (v >> length) != 0) ++length;
  n.zz = (50 - length) & ~1;
  n.mant = (v << n.zz) >> 34;
  int64_t y = table[n.mant >> 10];
  for (int step = 0; step < 2; ++step) {
    int64_t s = (y * y) >> 16;
    int64_t p = (n.mant * s) >> 16;
    int64_t r = 3 * 65536 - p;
    y = (y * r) >> 17;
  }
  n.y = y;
  return n;
}

int64_t scale(int64_t y, int zz, int e2) {
  int sh = e2 / 2 + zz / 2 - 22;
  if (sh >= 0) return std::min<int64_t>(y << sh, 32767);
  return std::min<int64_t>((y + (int64_t(1) << (-sh - 1))) >> -sh, 32767);
}

}  // namespace

GsopResult gsop_coefficients(const std::array<int64_t, 3> sums[2], int ns, int period) {
  GsopResult result;
  const int e = period + 8 + log2_of(ns / 8);
  const int o = e & 1;
  const int e2 = e + o;
  result.good = true;

  for (int p = 0; p < 2; ++p) {
    const int64_t sii = sums[p][0], sqq = sums[p][1], siq = sums[p][2];
    if ((sii >> e) < 16 || (sqq >> e) < 16) result.good = false;
    if (!result.good) continue;

    // In-phase scale
    Normalized in_phase = inverse_sqrt(sii << o);
    int64_t m11 = scale(in_phase.y, in_phase.zz, e2);
    int64_t inv = (in_phase.y * in_phase.y) >> 16;

    // Correlation ratio
    int a = 34 - in_phase.zz;
    int64_t siqa = clamp(shift_by(siq * (int64_t(1) << o), -a), -(1 << 17), (1 << 17) - 1);
    int64_t c = clamp(-((siqa * inv) >> 16), -(1 << 17), (1 << 17) - 1);
    int64_t t = (c * siqa) >> 16;

    // Residual of the quadrature lane
    int64_t vq = std::max<int64_t>((sqq << o) + shift_by(t, a), 1);
    Normalized quadrature = inverse_sqrt(vq);
    int64_t m22 = scale(quadrature.y, quadrature.zz, e2);
    int64_t m21 = clamp((m22 * c) >> 16, -32768, 32767);

    result.pol[p].m11 = m11;
    result.pol[p].m21 = m21;
    result.pol[p].m22 = m22;
  }
  return result;
}

void ingress_orient(PolVector& samples, bool conj, bool swap) {
  if (conj) {
    for (Sample& s : samples.x) s.q = -s.q;
    for (Sample& s : samples.y) s.q = -s.q;
  }
  if (swap) std::swap(samples.x, samples.y);
}

IngressModel::IngressModel(int ns) : ns_(ns), lanes_log2_(log2_of(ns)) {
  for (auto& h : history_) h.assign(15, 0);
}

IngressOutput IngressModel::step(const AdcVector& in, const IngressConfig& config) {
  IngressOutput out;
  const long k = count_;
  out.vector = k;

  // Clip count on the raw lanes
  for (const auto& lane : in.lane)
    for (int s : lane)
      if (s == -128 || s == 127) ++out.clip;

  // Deskew, then DC removal with the estimate of the earlier vectors
  std::array<std::vector<int64_t>, 4> z;
  for (int l = 0; l < 4; ++l) {
    std::vector<int> stream(history_[l].begin(), history_[l].end());
    stream.insert(stream.end(), in.lane[l].begin(), in.lane[l].end());
    int d = config.deskew[l] & 15;
    int64_t sum = 0;
    std::vector<int> x(ns_);
    for (int n = 0; n < ns_; ++n) {
      x[n] = stream[15 + n - d];
      sum += x[n];
    }
    int64_t dcq = (dc_[l] + (int64_t(1) << 21)) >> 22;
    z[l].resize(ns_);
    for (int n = 0; n < ns_; ++n) z[l][n] = 4 * int64_t(x[n]) - dcq;

    int64_t mean = sum * (int64_t(1) << (24 - lanes_log2_));
    dc_[l] += (mean - dc_[l]) >> config.dc_shift;

    history_[l].assign(stream.end() - 15, stream.end());
  }

  // Matrix in use for this vector
  if (!pending_.empty() && pending_.front().first == k) {
    const GsopResult& result = pending_.front().second;
    if (result.good) {
      matrix_[0] = result.pol[0];
      matrix_[1] = result.pol[1];
      if (!settled_) first_settled_ = k;
      settled_ = true;
      ++applied_;
    }
    pending_.pop_front();
  }
  bool start_up = !settled_;

  for (int p = 0; p < 2; ++p) {
    const std::vector<int64_t>& zi = z[p ? lane_yi : lane_xi];
    const std::vector<int64_t>& zq = z[p ? lane_yq : lane_xq];
    GsopMatrix m = config.gsop_en ? matrix_[p] : GsopMatrix();
    Vector& dest = p ? out.samples.y : out.samples.x;
    dest.resize(ns_);
    for (int n = 0; n < ns_; ++n) {
      int64_t oi = clamp((m.m11 * zi[n] + 512) >> 10, -2047, 2047);
      int64_t oq = clamp((m.m21 * zi[n] + m.m22 * zq[n] + 512) >> 10, -2047, 2047);
      dest[n] = Sample{static_cast<int32_t>(oi), static_cast<int32_t>(oq)};
    }
  }
  ingress_orient(out.samples, config.conj, config.swap);

  // Statistics on the decimated subset
  int64_t power = 0;
  for (int p = 0; p < 2; ++p) {
    const std::vector<int64_t>& zi = z[p ? lane_yi : lane_xi];
    const std::vector<int64_t>& zq = z[p ? lane_yq : lane_xq];
    for (int j = 0; j < ns_ / 8; ++j) {
      int n = 8 * j + static_cast<int>((k + k / 64) & 7);
      sums_[p][0] += zi[n] * zi[n];
      sums_[p][1] += zq[n] * zq[n];
      sums_[p][2] += zi[n] * zq[n];
      power += zi[n] * zi[n] + zq[n] * zq[n];
    }
  }

  // Loss of signal
  power >>= 2 + log2_of(ns_ / 8);
  bool low = power < config.los_threshold;
  bool high = power >= 2 * int64_t(config.los_threshold);
  if (los_ ? high : low) {
    if (++los_run_ >= config.los_window + 1) {
      los_ = !los_;
      los_run_ = 0;
    }
  } else {
    los_run_ = 0;
  }

  // Window results. A result seen under loss of signal is dropped, and so is the waiting one
  // when the first half of this window saw it.
  const long window = long(1) << (config.gsop_period + 8);
  const long position = k % window;
  if (los_) {
    window_los_ = true;
    if (position < window / 2) early_los_ = true;
  }
  if (position == window - 1) {
    if (early_los_ && !pending_.empty()) pending_.front().second.good = false;
    GsopResult result = gsop_coefficients(sums_, ns_, config.gsop_period);
    if (window_los_) result.good = false;
    pending_.emplace_back(k + 1 + window, result);
    ++results_;
    for (auto& s : sums_) s.fill(0);
    window_los_ = false;
    early_los_ = false;
  }

  out.los = los_;
  out.gsop_settled = settled_;
  out.suspect = (config.gsop_en && start_up) || los_;
  ++count_;
  return out;
}

IngressCycleOutput IngressCycleModel::cycle(bool valid, const AdcVector& in, const IngressConfig& config) {
  IngressCycleOutput out;
  if (valid) {
    IngressConfig unoriented = config;
    unoriented.conj = unoriented.swap = false;
    Entry entry{cycle_ + kLatency - 1, model_.step(in, unoriented)};
    flight_.push_back(entry);
    los_flight_.push_back(entry);
  }

  // Loss of signal leads its vector by one cycle
  while (!los_flight_.empty() && los_flight_.front().cycle - 1 <= cycle_) {
    los_ = los_flight_.front().out.los;
    los_flight_.pop_front();
  }

  // gsop_settled rises as the first vector with a good GSOP result enters the matrix product, four
  // cycles before it leaves. tg_seq leaves SETTLE on it, so the cycle decides which vectors the
  // commands of the next states meet.
  for (const Entry& entry : flight_) {
    if (entry.cycle - kSettledLead > cycle_) break;
    settled_ = settled_ || entry.out.gsop_settled;
  }

  // Conjugation and swap are taken as the vector enters the last stage
  if (!flight_.empty() && flight_.front().cycle == cycle_) {
    out.valid = true;
    out.vector = flight_.front().out;
    ingress_orient(out.vector.samples, config.conj, config.swap);
    out.clip = out.vector.clip;
    settled_ = settled_ || out.vector.gsop_settled;
    flight_.pop_front();
  }

  out.los = los_;
  out.gsop_settled = settled_;
  ++cycle_;
  return out;
}

}  // namespace tgm
