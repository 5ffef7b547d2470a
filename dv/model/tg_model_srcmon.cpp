#include "tg_model_srcmon.h"

#include <algorithm>

namespace tgm {

namespace {

int log2_int(int v) {
  int r = 0;
  while ((1 << r) < v) ++r;
  return r;
}

}  // namespace

SrcmonModel::SrcmonModel(int ns) : ns_(ns), nsym_(ns / 2) { clear(); }

void SrcmonModel::clear() {
  sample_ = 0;
  prev_x_.assign(nsym_, Sample{});
  prev_y_.assign(nsym_, Sample{});
  window_start_ = 8;
  c_re_.fill(0);
  c_im_.fill(0);
  px_ = py_ = 0;
  pending_.clear();
  corr_.fill(Sample{});
  ok_ = true;
  hits_ = 0;
}

SrcmonState SrcmonModel::step(const Vector& x, const Vector& y, const SrcmonConfig& config, bool restart) {
  SrcmonState state;
  if (restart) {
    clear();
    state.corr = corr_;
    state.ok = ok_;
    return state;
  }

  long i = sample_;
  if (i >= 8) {
    if (i == window_start_) window_log2_ = std::min(config.win_log2, 15);

    auto xs = [&](int n) { return n >= 0 ? x[n] : prev_x_[nsym_ + n]; };
    auto ys = [&](int n) { return n >= 0 ? y[n] : prev_y_[nsym_ + n]; };
    for (int d = -3; d <= 3; ++d) {
      for (int n = 0; n < nsym_; ++n) {
        Sample a = d >= 0 ? xs(n) : xs(n + d);
        Sample b = d >= 0 ? ys(n - d) : ys(n);
        c_re_[d + 3] += int64_t(a.i) * b.i + int64_t(a.q) * b.q;
        c_im_[d + 3] += int64_t(a.q) * b.i - int64_t(a.i) * b.q;
      }
    }
    for (int n = 0; n < nsym_; ++n) {
      px_ += int64_t(x[n].i) * x[n].i + int64_t(x[n].q) * x[n].q;
      py_ += int64_t(y[n].i) * y[n].i + int64_t(y[n].q) * y[n].q;
    }

    // Window end
    if (i == window_start_ + (1l << window_log2_) - 1) {
      int s = log2_int(nsym_) + window_log2_ + 5;
      Result r;
      int64_t p_x = std::min<int64_t>(65535, round_shift(px_, s));
      int64_t p_y = std::min<int64_t>(65535, round_shift(py_, s));
      for (int k = 0; k < 7; ++k) {
        int64_t cr = saturate(round_shift(c_re_[k], s), 16);
        int64_t ci = saturate(round_shift(c_im_[k], s), 16);
        r.corr[k] = Sample{static_cast<int32_t>(cr), static_cast<int32_t>(ci)};
        if (256 * (cr * cr + ci * ci) > int64_t(config.thresh) * p_x * p_y) r.hit = true;
      }
      pending_.push_back({i + 6, r});
      pending_.push_back({-(i + 11), r});
      c_re_.fill(0);
      c_im_.fill(0);
      px_ = py_ = 0;
      window_start_ = i + 1;
      ++windows_;
    }
  }

  // Results that act on this sample
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->first == i) {
      corr_ = it->second.corr;
      it = pending_.erase(it);
    } else if (it->first == -i && i > 0) {
      if (it->second.hit) {
        ++hit_windows_;
        if (++hits_ >= std::max(config.count, 1) && ok_) {
          ok_ = false;
          state.loss = true;
        }
      } else {
        hits_ = 0;
      }
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }

  prev_x_ = x;
  prev_y_ = y;
  ++sample_;
  state.corr = corr_;
  state.ok = ok_;
  return state;
}

}  // namespace tgm
