// tg_tr unit testbench
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtg_tr.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using namespace unit;

int g_ns = 8;
int g_kp = 6;
int g_ki = -1;
int g_lock_on = 32768;
int g_lock_off = 16384;

int64_t clamp(int64_t value, int64_t lo, int64_t hi) { return value < lo ? lo : (value > hi ? hi : value); }

struct Cplx {
  int64_t i = 0;
  int64_t q = 0;
  bool operator==(const Cplx& o) const { return i == o.i && q == o.q; }
};

// One input vector: X and Y, NS samples each
struct Vec {
  std::vector<Cplx> x, y;
  bool suspect = false;
};

// Symbol/midpoint pair of both polarizations
struct Pair {
  Cplx sym_x, mid_x, sym_y, mid_y;
  bool operator==(const Pair& o) const {
    return sym_x == o.sym_x && mid_x == o.mid_x && sym_y == o.sym_y && mid_y == o.mid_y;
  }
};

// Loop gains from the unit specification's recommendation, or from +kp= and +ki=
int default_ki() {
  if (g_ki >= 0) return g_ki;
  int log_ratio = 0;
  while ((8 << log_ratio) < g_ns) log_ratio++;
  return 3 + log_ratio / 2;
}

struct Controls {
  int kp = g_kp;
  int ki = default_ki();
  int weight = 0;
  int lock_on = g_lock_on;
  int lock_off = g_lock_off;
  int centroid = 0;
  bool mimo_lock = false;
  bool freewheel = false;
};

// Bit-true per-vector reference of the loop, from the unit specification
struct Model {
  static constexpr int kDelay = 27;
  static constexpr int kWriteLag = 12;
  static constexpr int kTurnLag = 26;
  static constexpr int kMetricLag = 28;
  static constexpr int kPowerLag = 23;
  static constexpr int kWrongLag = 26;
  static constexpr int kAmplitudeLag = 23;
  int ns, nsym, log_nsym, smooth_shift, block_log;
  int64_t pos = 0, pos_before = 0, freq = 0, freq_mean = 0;
  std::vector<int64_t> err_hist, turn_hist, ps_hist;
  std::vector<bool> steady_hist, unsteady_hist, wrong_hist;
  // Amplitude contrast, which only holds the lock
  std::vector<bool> amplitude_on_hist, amplitude_off_hist;
  bool amplitude_seen = false;
  int64_t amplitude_mean = 0, amplitude_spread = 0, amplitude_block = 0;
  long amplitude_index = 0;
  Vec prev;
  bool have_prev = false;
  Pair last_pair;
  bool last_valid = false;
  // Determinant state: tones of each vector, smoothers, lock sums and normalization
  std::vector<std::array<int64_t, 8>> tone_hist;
  int64_t smooth[8] = {}, smooth_prev[8] = {};
  std::vector<int64_t> q_re, q_im, q_rot, sum_square, gardner_hist, sum_re_hist, sum_im_hist, single_hist;
  std::vector<bool> flip_hist;
  std::vector<bool> sum_negative;
  int64_t coherent = 0, magnitude = 0, block_re = 0, block_im = 0, ps = 0;
  long block_index = 0;
  bool block_ready = false, started = false;
  int shift = 15;
  bool lock = false, hold = false, released = false, half_next = false, flip_next = false;
  int wrong_count = 0, steady_run = 0, unsteady_run = 0;
  // The tg_mimo inputs as registered on the core clock in the cycle before
  bool mimo_lock_q = false;
  int64_t centroid_q = 0, weight_q = 0;
  void sample(const Controls& c) {
    mimo_lock_q = c.mimo_lock;
    centroid_q = c.centroid;
    weight_q = c.weight;
  }
  int64_t centroid_term = 0;
  int warm = 0;
  long n = 0;
  struct Pending {
    std::vector<Pair> pairs;
    bool suspect_in;
  };
  std::vector<Pending> produced;
  std::vector<Pair> written;
  std::vector<bool> written_suspect;
  std::vector<int> mu_seen;
  long edge_slots = 0;
  long half_steps = 0;
  // Positions of the written pairs, for the accuracy check
  std::vector<double> position;

  explicit Model(int ns_value) : ns(ns_value), nsym(ns_value / 2) {
    log_nsym = 0;
    while ((1 << log_nsym) < nsym) log_nsym++;
    smooth_shift = log_nsym < 6 ? 8 - log_nsym : 2;
    block_log = log_nsym < 6 ? 6 - log_nsym : 1;
    mu_seen.assign(1024, 0);
  }

  static void taps(int m, int64_t h[4]) {
    int64_t a = int64_t(m) << 10, b = int64_t(m) * m, c = (b >> 10) * m;
    int64_t one = int64_t(1) << 20;
    int64_t nk[4] = {-c + 3 * b - 2 * a, 3 * c - 6 * b - 3 * a + 6 * one, -3 * c + 3 * b + 6 * a, c - a};
    for (int k = 0; k < 4; k++) h[k] = (nk[k] * 43691 + (int64_t(1) << 23)) >> 24;
  }

  static int64_t interp(const int64_t x[4], const int64_t h[4]) {
    int64_t sum = 0;
    for (int k = 0; k < 4; k++) sum += x[k] * h[k];
    return clamp((sum + (1 << 13)) >> 14, -2048, 2047);
  }

  static int highest_bit(int64_t value) {
    int bit = -1;
    for (int k = 0; k < 63; k++)
      if ((value >> k) & 1) bit = k;
    return bit;
  }

  // Eight tone sums of one vector's slots: in-phase T_S, V_X, V_D, V_C, then the quadrature parts
  std::array<int64_t, 8> tones(const std::vector<Pair>& pairs) {
    std::array<int64_t, 8> sum{};
    for (size_t i = 0; i < pairs.size(); i++) {
      const Pair& c = pairs[i];
      int64_t px = c.sym_x.i * c.sym_x.i + c.sym_x.q * c.sym_x.q - c.mid_x.i * c.mid_x.i - c.mid_x.q * c.mid_x.q;
      int64_t py = c.sym_y.i * c.sym_y.i + c.sym_y.q * c.sym_y.q - c.mid_y.i * c.mid_y.i - c.mid_y.q * c.mid_y.q;
      int64_t pr = 2 * ((c.sym_x.i * c.sym_y.i + c.sym_x.q * c.sym_y.q) - (c.mid_x.i * c.mid_y.i + c.mid_x.q * c.mid_y.q));
      int64_t pi = 2 * ((c.sym_x.q * c.sym_y.i - c.sym_x.i * c.sym_y.q) - (c.mid_x.q * c.mid_y.i - c.mid_x.i * c.mid_y.q));
      sum[0] += px + py;
      sum[1] += px - py;
      sum[2] += pr;
      sum[3] += pi;
      bool usable = i > 0 || last_valid;
      if (!usable) continue;
      const Pair& b = i > 0 ? pairs[i - 1] : last_pair;
      Cplx dx{c.sym_x.i - b.sym_x.i, c.sym_x.q - b.sym_x.q}, dy{c.sym_y.i - b.sym_y.i, c.sym_y.q - b.sym_y.q};
      const Cplx& mx = b.mid_x;
      const Cplx& my = b.mid_y;
      int64_t gx = mx.i * dx.i + mx.q * dx.q;
      int64_t gy = my.i * dy.i + my.q * dy.q;
      int64_t gr = mx.i * dy.i + mx.q * dy.q + my.i * dx.i + my.q * dx.q;
      int64_t gi = mx.q * dy.i - mx.i * dy.q + my.i * dx.q - my.q * dx.i;
      sum[4] += gx + gy;
      sum[5] += gx - gy;
      sum[6] += gr;
      sum[7] += gi;
    }
    return sum;
  }

  // One valid vector arrives (edge n). Fills written/written_suspect.
  void step(const Vec& in, const Controls& ctl) {
    bool fw = ctl.freewheel || hold;
    bool mute = ctl.freewheel || (hold && !released);
    released = hold && (released || ctl.freewheel);
    bool lock_before = lock;
    const int64_t tone_max = 32767;

    // Write of vector n - 12, seen with the lock state before this edge
    if (n >= kWriteLag) {
      const Pending& p = produced[n - kWriteLag];
      bool suspect = p.suspect_in || !lock || fw;
      for (const Pair& pair : p.pairs) {
        written.push_back(pair);
        written_suspect.push_back(suspect);
      }
    }

    // Loop filter, with the half-symbol step decided at the edge before
    int64_t u = n >= kDelay ? err_hist[n - kDelay] : 0;
    int64_t prop = mute ? 0 : clamp((u << 13) >> ctl.kp, -(1 << 20), 1 << 20);
    bool half_now = half_next;
    half_next = false;
    int64_t turn = n >= kTurnLag ? turn_hist[n - kTurnLag] : 0;
    bool outward = (turn < 0 && freq >= 8192) || (turn >= 0 && freq <= -8192);
    if (lock_before || outward) turn = 0;
    int64_t freq_next = fw ? clamp(freq_mean >> 10, -16384, 16383) : clamp(freq - (u >> ctl.ki) - turn, -16384, 16383);
    if (!fw) freq_mean += freq - (log_nsym >= 5 ? prop >> log_nsym : 0) - (freq_mean >> 10);

    // Lock decision from the metric of vector n - 28 and the power of vector n - 23, and the
    // half-symbol test while timing is locked and the equalizer is not
    if (n >= kMetricLag) {
      bool power_ok = (ps_hist[n - kPowerLag] >> 12) >= 16;
      steady_run = steady_hist[n - kMetricLag] ? std::min(steady_run + 1, 48) : 0;
      unsteady_run = unsteady_hist[n - kMetricLag] ? std::min(unsteady_run + 1, 48) : 0;
      bool amplitude_off = amplitude_off_hist[n - kAmplitudeLag];
      bool rise = !lock && warm >= 256 && power_ok && steady_run == 48;
      bool amplitude_on = amplitude_on_hist[n - kAmplitudeLag];
      int fall_run = amplitude_seen ? 8 : 48;
      bool fall = lock && (!power_ok || (unsteady_run >= fall_run && amplitude_off) || ctl.freewheel);
      bool half_test = lock && !mimo_lock_q && wrong_hist[n - kWrongLag];
      if (half_test && wrong_count == 63) {
        half_next = true;
        wrong_count = 0;
      } else {
        wrong_count = half_test ? wrong_count + 1 : 0;
      }
      if (fall) {
        lock = false;
        hold = true;
        warm = 0;
        amplitude_seen = false;
      } else {
        if (lock && amplitude_on) amplitude_seen = true;
        if (rise) {
          lock = true;
          hold = false;
        }
        warm = ctl.freewheel ? 0 : std::min(warm + 1, 256);
      }
    }

    // Determinant pipeline of earlier vectors, register by register as at this edge
    centroid_term = mimo_lock_q ? centroid_q * weight_q * 4 : 0;
    int shift_before = shift;
    int64_t magnitude_before = magnitude;
    int64_t coherent_before = coherent;
    bool started_before = started;
    // The shifts take the larger of M / 4 and a quarter of the power of the smoothed sum tone
    // that vector n - 25 was multiplied by
    int64_t tone_power = 0;
    if (n >= 25) tone_power = sum_re_hist[n - 25] * sum_re_hist[n - 25] + sum_im_hist[n - 25] * sum_im_hist[n - 25];
    int64_t reference_before = std::max(magnitude_before >> 2, tone_power >> 2);
    // Stage 20: products with the smoothed tones of two updates back, then the smoother update
    if (n >= 20) {
      long w = n - 20;
      const auto& t = tone_hist[w];
      int64_t u_tone[8];
      // The first vector after a half-symbol step negates the smoothers and its own smoothed tones
      bool flip = flip_hist[w];
      for (int k = 0; k < 8; k++) {
        u_tone[k] = smooth_prev[k] >> smooth_shift;
        if (flip) u_tone[k] = u_tone[k] == -32768 ? 32767 : -u_tone[k];
      }
      int64_t re = 0, im = 0, rot = 0;
      for (int k = 0; k < 4; k++) {
        int64_t sign = k == 0 ? 1 : -1;
        re += sign * (t[k] * u_tone[k] - t[k + 4] * u_tone[k + 4]);
        im += sign * (t[k] * u_tone[k + 4] + t[k + 4] * u_tone[k]);
        rot += t[k + 4] * u_tone[k] - t[k] * u_tone[k + 4];
      }
      gardner_hist.push_back(t[4]);
      sum_re_hist.push_back(u_tone[0]);
      sum_im_hist.push_back(u_tone[4]);
      q_re.push_back(re);
      q_im.push_back(im);
      q_rot.push_back(rot);
      sum_square.push_back(u_tone[0] * u_tone[0]);
      sum_negative.push_back(u_tone[0] < 0);
      if (!ctl.freewheel) {
        for (int k = 0; k < 8; k++) {
          int64_t base = flip ? -smooth[k] : smooth[k];
          smooth_prev[k] = base;
          smooth[k] = base - (base >> smooth_shift) + t[k];
        }
      }
    }
    // Magnitude from the block completed at the edge before
    if (block_ready) {
      int64_t b = (std::llabs(block_re) + std::llabs(block_im)) >> block_log;
      magnitude = started ? magnitude - (magnitude >> 2) + b : b << 2;
      started = true;
    }
    block_ready = false;
    // Stage 24: normalized detector and rotation, lock sums, block sums
    if (n >= 24) {
      long w = n - 24;
      int64_t det = clamp(q_im[w] >> shift_before, -tone_max, tone_max);
      // Single-period term of this vector, added three vectors later
      int64_t single = 0;
      if (started_before) {
        int64_t qn_re = clamp(q_re[w] >> shift_before, -tone_max, tone_max);
        int64_t qn_im = clamp(q_im[w] >> shift_before, -tone_max, tone_max);
        int64_t level = std::min<int64_t>(reference_before >> shift_before, 1023);
        int64_t term = level * gardner_hist[w] + qn_im * sum_re_hist[w] - qn_re * sum_im_hist[w];
        int root = std::max(highest_bit(reference_before), 0) / 2 + 2;
        single = term >> root;
      }
      single_hist.push_back(single);
      if (w >= 3) det = clamp(det + single_hist[w - 3], -tone_max, tone_max);
      int64_t rot = clamp(q_rot[w] >> shift_before, -tone_max, tone_max);
      int64_t cent = centroid_term;
      const int64_t err_max = (int64_t(1) << 23) - 1;
      err_hist.push_back(clamp(det + cent, -err_max, err_max));
      int turn_shift = log_nsym < 6 ? 12 - 2 * log_nsym : 0;
      turn_hist.push_back(rot >> turn_shift);
      if (!ctl.freewheel) {
        coherent = coherent - (coherent >> 6) + q_re[w];
        bool first = (block_index & ((1L << block_log) - 1)) == 0;
        bool last = (block_index & ((1L << block_log) - 1)) == (1L << block_log) - 1;
        block_re = (first ? 0 : block_re) + q_re[w];
        block_im = (first ? 0 : block_im) + q_im[w];
        block_index++;
        block_ready = last;
      }
    }
    // Stage 25 to 27: metric, thresholds and the half-symbol test
    if (n >= 25) {
      long w = n - 25;
      int64_t mean = magnitude_before >> 2;
      int64_t cn = clamp((coherent_before >> 6) >> shift_before, -tone_max, tone_max);
      int64_t dn = std::min<int64_t>(mean >> shift_before, 1023);
      bool tone = mean >= (int64_t(1) << 20);
      steady_hist.push_back(tone && (cn << 16) >= dn * ctl.lock_on);
      unsteady_hist.push_back(!tone || (cn << 16) < dn * ctl.lock_off);
      wrong_hist.push_back(sum_negative[w] && sum_square[w] >= (mean >> 2));
    }
    if (started_before) {
      int lead = highest_bit(reference_before) - 8;
      shift = std::min(std::max(lead, 0), 31);
    }

    // Slots of vector n
    int64_t step = (int64_t(1) << 25) + freq;
    int64_t limit = int64_t(ns) << 24;
    int count = 0;
    while (count <= nsym && pos + count * step < limit) count++;
    std::vector<Cplx> bx(2 * ns), by(2 * ns);
    for (int k = 0; k < ns; k++) {
      bx[k] = have_prev ? prev.x[k] : Cplx();
      by[k] = have_prev ? prev.y[k] : Cplx();
      bx[ns + k] = in.x[k];
      by[ns + k] = in.y[k];
    }
    Pending pend;
    pend.suspect_in = in.suspect || (have_prev && prev.suspect);
    flip_hist.push_back(flip_next);
    flip_next = false;
    for (int i = 0; i < count; i++) {
      int64_t p = pos + i * step;
      int64_t whole = p >> 24;
      int m = int((p >> 14) & 1023);
      mu_seen[m]++;
      if (whole == -1 || whole == ns - 1) edge_slots++;
      int64_t base = ns - 4 + whole;
      int64_t h[4];
      taps(m, h);
      Pair pair;
      int64_t xs[4];
      auto fill = [&](const std::vector<Cplx>& buf, int64_t start, bool imag) {
        for (int k = 0; k < 4; k++) xs[k] = imag ? buf[start + k].q : buf[start + k].i;
      };
      fill(bx, base - 1, false);
      pair.sym_x.i = interp(xs, h);
      fill(bx, base - 1, true);
      pair.sym_x.q = interp(xs, h);
      fill(bx, base, false);
      pair.mid_x.i = interp(xs, h);
      fill(bx, base, true);
      pair.mid_x.q = interp(xs, h);
      fill(by, base - 1, false);
      pair.sym_y.i = interp(xs, h);
      fill(by, base - 1, true);
      pair.sym_y.q = interp(xs, h);
      fill(by, base, false);
      pair.mid_y.i = interp(xs, h);
      fill(by, base, true);
      pair.mid_y.q = interp(xs, h);
      pend.pairs.push_back(pair);
      position.push_back(double(n) * ns - 4.0 + double(p) / 16777216.0);
    }

    // Tones and power of vector n
    std::array<int64_t, 8> sum = tones(pend.pairs);
    std::array<int64_t, 8> scaled;
    for (int k = 0; k < 8; k++) scaled[k] = clamp(sum[k] >> (log_nsym + 4), -tone_max, tone_max);
    tone_hist.push_back(scaled);
    if (count > 0) {
      last_pair = pend.pairs[count - 1];
      last_valid = true;
    }
    int64_t p_sum = 0;
    for (const Pair& pr : pend.pairs) {
      p_sum += std::llabs(pr.sym_x.i) + std::llabs(pr.sym_x.q) + std::llabs(pr.sym_y.i) + std::llabs(pr.sym_y.q);
      p_sum += std::llabs(pr.mid_x.i) + std::llabs(pr.mid_x.q) + std::llabs(pr.mid_y.i) + std::llabs(pr.mid_y.q);
    }
    ps = ps - (ps >> 6) + p_sum;
    int64_t contrast = 0;
    for (const Pair& pr : pend.pairs) {
      contrast += std::llabs(pr.sym_x.i) + std::llabs(pr.sym_x.q) + std::llabs(pr.sym_y.i) + std::llabs(pr.sym_y.q);
      contrast -= std::llabs(pr.mid_x.i) + std::llabs(pr.mid_x.q) + std::llabs(pr.mid_y.i) + std::llabs(pr.mid_y.q);
    }
    int amplitude_log = log_nsym < 6 ? 6 - log_nsym : 0;
    amplitude_mean = amplitude_mean - (amplitude_mean >> 6) + contrast;
    if ((amplitude_index & ((1L << amplitude_log) - 1)) == 0) {
      amplitude_spread = amplitude_spread + std::llabs(amplitude_block) - (amplitude_spread >> (6 - amplitude_log));
      amplitude_block = contrast;
    } else {
      amplitude_block += contrast;
    }
    amplitude_index++;
    amplitude_on_hist.push_back((amplitude_mean >> 6) * 65536 >= (amplitude_spread >> 6) * ctl.lock_on);
    amplitude_off_hist.push_back((amplitude_mean >> 6) * 65536 < (amplitude_spread >> 6) * ctl.lock_off);
    ps_hist.push_back(ps);
    produced.push_back(pend);

    pos_before = pos;
    pos = pos + count * step - limit - prop;
    if (half_now) {
      pos += pos >= (int64_t(1) << 24) ? -(int64_t(1) << 24) : (int64_t(1) << 24);
      half_steps++;
      flip_next = true;
    }
    freq = freq_next;
    prev = in;
    have_prev = true;
    n++;
  }
};

// Harness around the RTL
struct Harness {
  Vtg_tr* dut;
  uint64_t cycle = 0;
  std::vector<Pair> out_pairs;
  std::vector<bool> out_vector_suspect;
  long overflow = 0, underflow = 0;
  int max_fill = 0;
  explicit Harness(Vtg_tr* d) : dut(d) {}

  void controls(const Controls& c) {
    dut->cfg_kp_shift = c.kp;
    dut->cfg_ki_shift = c.ki;
    dut->cfg_centroid_weight = c.weight;
    dut->cfg_lock_on = c.lock_on;
    dut->cfg_lock_off = c.lock_off;
    dut->mimo_centroid = c.centroid;
    dut->mimo_lock = c.mimo_lock;
    dut->seq_freewheel = c.freewheel;
  }

  void drive(bool valid, const Vec* v) {
    dut->in_valid = valid;
    dut->in_suspect = v ? v->suspect : 0;
    for (int k = 0; k < g_ns; k++) {
      int64_t xi = v ? v->x[k].i : 0x155, xq = v ? v->x[k].q : 0x2AA;
      int64_t yi = v ? v->y[k].i : 0x3C3, yq = v ? v->y[k].q : 0x0F0;
      put(dut->in_x_data, k * 24, 12, xi);
      put(dut->in_x_data, k * 24 + 12, 12, xq);
      put(dut->in_y_data, k * 24, 12, yi);
      put(dut->in_y_data, k * 24 + 12, 12, yq);
    }
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
    if (dut->repack_overflow) overflow++;
    if (dut->repack_underflow) underflow++;
    max_fill = std::max<int>(max_fill, dut->repack_fill);
    if (dut->out_valid) {
      for (int m = 0; m < g_ns / 2; m++) {
        Pair p;
        p.sym_x.i = get_signed(dut->out_x_data, (2 * m) * 24, 12);
        p.sym_x.q = get_signed(dut->out_x_data, (2 * m) * 24 + 12, 12);
        p.mid_x.i = get_signed(dut->out_x_data, (2 * m + 1) * 24, 12);
        p.mid_x.q = get_signed(dut->out_x_data, (2 * m + 1) * 24 + 12, 12);
        p.sym_y.i = get_signed(dut->out_y_data, (2 * m) * 24, 12);
        p.sym_y.q = get_signed(dut->out_y_data, (2 * m) * 24 + 12, 12);
        p.mid_y.i = get_signed(dut->out_y_data, (2 * m + 1) * 24, 12);
        p.mid_y.q = get_signed(dut->out_y_data, (2 * m + 1) * 24 + 12, 12);
        out_pairs.push_back(p);
      }
      out_vector_suspect.push_back(dut->out_suspect);
    }
  }

  void reset() {
    dut->rst_n = 0;
    dut->seq_restart = 0;
    drive(false, nullptr);
    for (int i = 0; i < 4; i++) tick();
    dut->rst_n = 1;
    out_pairs.clear();
    out_vector_suspect.clear();
    overflow = underflow = 0;
    max_fill = 0;
  }
};

std::vector<Vec> load_record(const std::string& name, long& nvec) {
  std::ifstream file("tr_" + name + ".bin", std::ios::binary | std::ios::ate);
  std::vector<Vec> out;
  if (!file) return out;
  long bytes = long(file.tellg());
  file.seekg(0);
  std::vector<int16_t> raw(bytes / 2);
  file.read(reinterpret_cast<char*>(raw.data()), bytes);
  nvec = long(raw.size()) / (4 * g_ns);
  out.resize(nvec);
  for (long v = 0; v < nvec; v++) {
    out[v].x.resize(g_ns);
    out[v].y.resize(g_ns);
    for (int k = 0; k < g_ns; k++) {
      const int16_t* px = &raw[((v * 2 + 0) * g_ns + k) * 2];
      const int16_t* py = &raw[((v * 2 + 1) * g_ns + k) * 2];
      out[v].x[k] = Cplx{px[0], px[1]};
      out[v].y[k] = Cplx{py[0], py[1]};
    }
  }
  return out;
}

// Runs a record through RTL and model with the ADC idle cycle and optional random bubbles
constexpr int kDrainCycles = 8;

struct RunStats {
  long cycles = 0;
  long vectors = 0;
  long compared = 0;
  long pair_errors = 0;
  long suspect_errors = 0;
  long lock_cycle = -1;
};

template <typename Hook>
RunStats run(Harness& h, Model& model, const std::vector<Vec>& rec, long ncycles, Controls& ctl, double bubble_rate,
             uint32_t seed, Hook hook) {
  RunStats st;
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  long v = 0;
  for (long c = 0; c < ncycles && v < long(rec.size()); c++) {
    hook(c, v, ctl);
    h.controls(ctl);
    bool idle = (h.cycle % 1024) == 1023;
    bool valid = !idle && uni(rng) >= bubble_rate;
    if (valid) {
      model.step(rec[v], ctl);
      h.drive(true, &rec[v]);
      v++;
    } else {
      h.drive(false, nullptr);
    }
    h.tick();
    model.sample(ctl);
    if (st.lock_cycle < 0 && h.dut->tr_lock) st.lock_cycle = c;
    st.cycles++;
  }
  st.vectors = v;
  // Idle cycles let the re-packer emit every full vector it holds, so only the last partial
  // vector stays behind
  for (int c = 0; c < kDrainCycles; c++) {
    h.drive(false, nullptr);
    h.tick();
  }
  // Output pairs in order against the model's written pairs
  size_t n = std::min(h.out_pairs.size(), model.written.size());
  for (size_t k = 0; k < n; k++) {
    st.compared++;
    if (!(h.out_pairs[k] == model.written[k])) st.pair_errors++;
  }
  size_t nsym = size_t(g_ns / 2);
  for (size_t ov = 0; ov < h.out_vector_suspect.size() && (ov + 1) * nsym <= model.written_suspect.size(); ov++) {
    bool expect = false;
    for (size_t k = ov * nsym; k < (ov + 1) * nsym; k++) expect = expect || model.written_suspect[k];
    if (expect != bool(h.out_vector_suspect[ov])) st.suspect_errors++;
  }
  return st;
}

auto no_hook = [](long, long, Controls&) {};

std::string stats_text(const RunStats& st, const Harness& h, const Model& m) {
  char text[300];
  std::snprintf(text, sizeof text,
                "%ld cycles, %ld vectors, %zu pairs out of %zu written, %ld compared, %ld data errors, %ld suspect "
                "errors, max fill %d, %ld overflow, %ld underflow",
                st.cycles, st.vectors, h.out_pairs.size(), m.written.size(), st.compared, st.pair_errors,
                st.suspect_errors, h.max_fill, h.overflow, h.underflow);
  return text;
}

// Double-precision cubic Lagrange interpolation of the record at a sample position
double lagrange(const std::vector<Vec>& rec, double position, int pol, bool imag) {
  double base = std::floor(position);
  double mu = position - base;
  long b = long(base);
  double h[4] = {-mu * (mu - 1) * (mu - 2) / 6.0, (mu + 1) * (mu - 1) * (mu - 2) / 2.0,
                 -(mu + 1) * mu * (mu - 2) / 2.0, (mu + 1) * mu * (mu - 1) / 6.0};
  double sum = 0.0;
  for (int k = 0; k < 4; k++) {
    long idx = b - 1 + k;
    if (idx < 0) continue;
    const Cplx& s = pol == 0 ? rec[idx / g_ns].x[idx % g_ns] : rec[idx / g_ns].y[idx % g_ns];
    sum += h[k] * double(imag ? s.q : s.i);
  }
  return sum;
}

void test_interpolation(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  RunStats st = run(h, model, rec, 6000, ctl, 0.0, 7, no_hook);
  // Accuracy of the written pairs against the exact Lagrange value at the truncated mu and at the
  // exact position
  double worst_mu = 0.0, worst_exact = 0.0;
  for (size_t k = 0; k < model.written.size(); k++) {
    double pos = model.position[k];
    double truncated = std::floor(pos) + std::floor((pos - std::floor(pos)) * 1024.0) / 1024.0;
    const Pair& p = model.written[k];
    const Cplx* got[4] = {&p.sym_x, &p.mid_x, &p.sym_y, &p.mid_y};
    for (int point = 0; point < 4; point++) {
      int pol = point / 2;
      double offset = (point % 2) ? 1.0 : 0.0;
      for (int imag = 0; imag < 2; imag++) {
        double value = double(imag ? got[point]->q : got[point]->i);
        double ref_mu = lagrange(rec, truncated + offset, pol, imag);
        double ref_exact = lagrange(rec, pos + offset, pol, imag);
        if (std::fabs(ref_mu) < 2047) worst_mu = std::max(worst_mu, std::fabs(value - ref_mu));
        if (std::fabs(ref_exact) < 2047) worst_exact = std::max(worst_exact, std::fabs(value - ref_exact));
      }
    }
  }
  int bins_hit = 0;
  for (int b = 0; b < 64; b++) {
    int hits = 0;
    for (int m = b * 16; m < b * 16 + 16; m++) hits += model.mu_seen[m];
    bins_hit += hits > 0;
  }
  char text[300];
  std::snprintf(text, sizeof text,
                ", worst error %.3f LSB at the same mu, %.3f LSB at the exact position, %d of 64 mu bins, %ld "
                "slots at the vector edges",
                worst_mu, worst_exact, bins_hit, model.edge_slots);
  // Tolerance: 1 LSB at the same mu; at the exact position the mu truncation (2^-10 sample) adds up
  // to the slope of the signal times 2^-10
  bool ok = st.pair_errors == 0 && st.compared > 1000 && worst_mu <= 1.0 && worst_exact <= 4.0 && bins_hit == 64 &&
            model.edge_slots > 0;
  report("interpolation", ok, stats_text(st, h, model) + text);
}

// RMS distance in samples between the model's symbol positions and the true symbol instants of
// the record, over the second half of the run
double timing_error(const Model& model, double ppm, double delay) {
  double sum = 0.0;
  long count = 0;
  for (size_t k = model.position.size() / 2; k < model.position.size(); k++) {
    double phase = model.position[k] / 2.0 * (1.0 + ppm * 1e-6) + delay;
    double error = phase - std::floor(phase + 0.5);
    sum += 4.0 * error * error;
    count++;
  }
  return count ? std::sqrt(sum / count) : 1e9;
}

// Mean signed timing error in samples (positive = late) over the second half of the run
double timing_bias(const Model& model, double ppm, double delay) {
  double sum = 0.0;
  long count = 0;
  for (size_t k = model.position.size() / 2; k < model.position.size(); k++) {
    double phase = model.position[k] / 2.0 * (1.0 + ppm * 1e-6) + delay;
    sum += 2.0 * (phase - std::floor(phase + 0.5));
    count++;
  }
  return count ? sum / count : 1e9;
}

// Sign and scale of the centroid term
void test_centroid_term(Vtg_tr* dut, const std::vector<Vec>& rec) {
  // A centroid of +0.0625 sample (1 in Q4.4) at a weight of 37 adds 148 to the loop error. The
  // detector's S-curve peaks near 384 at a quarter sample, so the loop settles where
  // 384 sin(2 pi t) = -148, about 0.063 sample early.
  // The equalizer locks only after timing has settled on its half symbol.
  Harness h(dut);
  Controls ctl;
  ctl.centroid = 1;
  ctl.weight = 37;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  auto equalizer = [](long, long v, Controls& c) { c.mimo_lock = v >= 3000; };
  RunStats st = run(h, model, rec, 8000, ctl, 0.0, 41, equalizer);
  double bias = timing_bias(model, 200.0, 0.37);
  double jitter = timing_error(model, 200.0, 0.37);
  char text[120];
  std::snprintf(text, sizeof text, ", timing offset %.3f sample (expected near -0.06), %.3f sample RMS", bias, jitter);
  report("centroid_term", st.pair_errors == 0 && st.suspect_errors == 0 && bias > -0.1 && bias < -0.03,
         stats_text(st, h, model) + text);
}

void test_ppm(Vtg_tr* dut, const std::vector<Vec>& rec, const char* name, double bubble_rate, double ppm,
              double delay) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  RunStats st = run(h, model, rec, 22000, ctl, bubble_rate, 11, no_hook);
  // Conservation: every written pair comes out once, in order, apart from the fewer than NSYM
  // still held after the drain
  long nsym = g_ns / 2;
  long held = long(model.written.size()) - long(h.out_pairs.size());
  long fill_end = h.dut->repack_fill;
  int bound = g_ns == 8 ? 9 : 2 * int(nsym) + int(std::ceil(0.2046 * nsym));
  double jitter = timing_error(model, ppm, delay);
  // Tolerance: 0.15 sample RMS timing error once locked, at the recommended gains
  bool ok = st.cycles >= 20000 && st.pair_errors == 0 && st.suspect_errors == 0 && held == fill_end && held < nsym &&
            h.overflow == 0 && h.underflow == 0 && h.max_fill <= bound && st.lock_cycle >= 0 && jitter < 0.15;
  char text[160];
  std::snprintf(text, sizeof text,
                ", %ld pairs held at the end, fill bound %d, lock at cycle %ld, freq %d, timing error %.3f sample RMS",
                held, bound, st.lock_cycle, int(int32_t(int16_t(dut->tr_freq))), jitter);
  report(std::string("ppm_") + name, ok, stats_text(st, h, model) + text);
}

// +200 ppm behind a random polarization rotation with AWGN at 12 dB SNR per symbol. The loop must
// lock, keep the integrator off its limits and track within 0.2 sample RMS.
void test_noise(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  int32_t freq_worst = 0;
  long worst_vector = 0;
  auto hook = [&](long, long v, Controls&) {
    int32_t freq = int32_t(int16_t(h.dut->tr_freq));
    if (std::abs(freq) > std::abs(freq_worst)) {
      freq_worst = freq;
      worst_vector = v;
    }
  };
  RunStats st = run(h, model, rec, 22000, ctl, 0.0, 51, hook);
  double jitter = timing_error(model, 200.0, 0.23);
  int32_t freq = int32_t(int16_t(dut->tr_freq));
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && st.lock_cycle >= 0 && dut->tr_lock &&
            std::abs(freq_worst) < 16000 && jitter < 0.2;
  char text[240];
  std::snprintf(text, sizeof text,
                ", lock at cycle %ld, locked at the end %d, freq %d, largest |freq| %d at vector %ld, "
                "timing error %.3f sample RMS",
                st.lock_cycle, int(dut->tr_lock), freq, std::abs(freq_worst), worst_vector, jitter);
  report("noise_12db", ok, stats_text(st, h, model) + text);
}

// +200 ppm behind a rotation of 45 degrees, where the L1 contrast is negative on time. The energy
// contrast alone must raise the lock and hold it.
void test_rotation(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  long drops = 0;
  bool before = false;
  auto hook = [&](long, long, Controls&) {
    if (before && !h.dut->tr_lock) drops++;
    before = h.dut->tr_lock;
  };
  RunStats st = run(h, model, rec, 22000, ctl, 0.0, 61, hook);
  double jitter = timing_error(model, 200.0, 0.37);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && st.lock_cycle >= 0 && dut->tr_lock && drops == 0 &&
            jitter < 0.15;
  char text[160];
  std::snprintf(text, sizeof text, ", lock at cycle %ld, %ld drops, locked at the end %d, timing error %.3f sample RMS",
                st.lock_cycle, drops, int(dut->tr_lock), jitter);
  report("rotation_45", ok, stats_text(st, h, model) + text);
}

// RMS timing error in samples over the symbols laid out in vectors first to last
double timing_error_between(const Model& model, double ppm, double delay, long first, long last) {
  double sum = 0.0;
  long count = 0;
  for (double position : model.position) {
    long vector = long(position / g_ns);
    if (vector < first || vector >= last) continue;
    double phase = position / 2.0 * (1.0 + ppm * 1e-6) + delay;
    double error = phase - std::floor(phase + 0.5);
    sum += 4.0 * error * error;
    count++;
  }
  return count ? std::sqrt(sum / count) : 1e9;
}

// One source on both outputs from vector 6,000 to 14,000 at +200 ppm and 20 dB, where Q is noise
// alone. The single-period term of the sum tone must hold the loop: the lock rises before the
// channel turns, never drops, the integrator stays within 2,000 of its mean before the turn, and
// the timing error stays below 0.15 sample RMS on the rank-one channel.
void test_rank_one(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  long drops = 0;
  bool before = false;
  double freq_sum = 0.0;
  long freq_count = 0;
  std::vector<int32_t> freq_turned;
  auto hook = [&](long, long v, Controls&) {
    if (before && !h.dut->tr_lock) drops++;
    before = h.dut->tr_lock;
    int32_t freq = int32_t(int16_t(h.dut->tr_freq));
    if (v >= 4000 && v < 6000) {
      freq_sum += freq;
      freq_count++;
    }
    if (v >= 6000 && v < 14200) freq_turned.push_back(freq);
  };
  RunStats st = run(h, model, rec, 22000, ctl, 0.0, 71, hook);
  double freq_mean = freq_count ? freq_sum / freq_count : 0.0;
  double freq_worst = 0.0;
  for (int32_t freq : freq_turned) freq_worst = std::max(freq_worst, std::fabs(freq - freq_mean));
  double jitter = timing_error_between(model, 200.0, 0.61, 6500, 14000);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && st.lock_cycle >= 0 && st.lock_cycle < 6000 && drops == 0 &&
            dut->tr_lock && freq_count > 0 && freq_worst < 2000.0 && jitter < 0.15;
  char text[240];
  std::snprintf(text, sizeof text,
                ", lock at cycle %ld, %ld drops, locked at the end %d, freq mean %.0f before the turn, largest "
                "step from it %.0f, timing error %.3f sample RMS on the rank-one channel",
                st.lock_cycle, drops, int(dut->tr_lock), freq_mean, freq_worst, jitter);
  report("rank_one", ok, stats_text(st, h, model) + text);
}

// A clock step of -5,000 ppm after 6,000 vectors, beyond the loop's reach. The lock must drop
// within 200 vectors and stay down while the clock slips, although the energy ratio passes the
// lock-on level now and then.
void test_clock_step(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  const long step = 6000;
  bool locked_before = false;
  long fall = -1, rises_after = 0;
  bool before = false;
  auto hook = [&](long, long v, Controls&) {
    bool lock = h.dut->tr_lock;
    if (v == step) locked_before = lock;
    if (v > step && before && !lock && fall < 0) fall = v - step;
    if (fall >= 0 && !before && lock) rises_after++;
    before = lock;
  };
  RunStats st = run(h, model, rec, 22000, ctl, 0.0, 71, hook);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && locked_before && fall >= 0 && fall <= 200 &&
            rises_after == 0;
  char text[160];
  std::snprintf(text, sizeof text, ", locked at the step %d, lock dropped %ld vectors after it, %ld rises after",
                int(locked_before), fall, rises_after);
  report("clock_step", ok, stats_text(st, h, model) + text);
}

void test_bubbles(Vtg_tr* dut, const std::vector<Vec>& rec) {
  std::vector<Pair> first;
  std::vector<bool> first_suspect;
  long errors = 0;
  for (int pattern = 0; pattern < 2; pattern++) {
    Harness h(dut);
    Controls ctl;
    h.controls(ctl);
    h.reset();
    Model model(g_ns);
    // The ADC idle cycle alone, then 1% random bubbles on top of it
    RunStats st = run(h, model, rec, pattern == 0 ? 3000 : 3100, ctl, pattern == 0 ? 0.0 : 0.01, 100 + pattern, no_hook);
    errors += st.pair_errors + st.suspect_errors + h.overflow + h.underflow;
    size_t n = std::min<size_t>(h.out_pairs.size(), 2900 * g_ns / 2);
    if (pattern == 0) {
      first.assign(h.out_pairs.begin(), h.out_pairs.begin() + n);
      first_suspect = h.out_vector_suspect;
    } else {
      size_t m = std::min(n, first.size());
      for (size_t k = 0; k < m; k++) errors += !(h.out_pairs[k] == first[k]);
      size_t vs = std::min(h.out_vector_suspect.size(), first_suspect.size());
      for (size_t k = 0; k < vs; k++) errors += h.out_vector_suspect[k] != first_suspect[k];
      char text[160];
      std::snprintf(text, sizeof text, "%zu pairs and %zu vector flags compared, %ld differences", m, vs, errors);
      report("bubble_independence", errors == 0 && m > 1000 && n >= first.size(), text);
    }
  }
}

void test_lock_loss_freewheel(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  // Lock on the signal, then a freewheel command, then a dead signal (zeros) causing timing loss
  std::vector<Vec> mod(rec.begin(), rec.begin() + std::min<size_t>(rec.size(), 14000));
  // A few suspect input vectors while locked, whose pairs must leave flagged
  for (size_t v = 7000; v < 7010 && v < mod.size(); v++) mod[v].suspect = true;
  for (size_t v = 9000; v < 11000 && v < mod.size(); v++) {
    for (int k = 0; k < g_ns; k++) {
      mod[v].x[k] = Cplx();
      mod[v].y[k] = Cplx();
    }
  }
  bool locked_before = false, freq_held = true, lost = false, freq_held_loss = true, relocked = false;
  int32_t freq_at_fw = 0, freq_at_loss = 0;
  long loss_cycle = -1;
  auto hook = [&](long c, long v, Controls& c2) {
    c2.freewheel = (v >= 5000 && v < 6000);
    if (v == 4999) locked_before = h.dut->tr_lock;
    if (v == 5002) freq_at_fw = int32_t(int16_t(h.dut->tr_freq));
    if (v > 5030 && v < 6000 && int32_t(int16_t(h.dut->tr_freq)) != freq_at_fw) freq_held = false;
    if (v > 9000 && !lost && !h.dut->tr_lock) {
      lost = true;
      loss_cycle = c;
    }
    // The integrator takes the mean in the first vectors of the holdover and keeps it
    if (lost && c == loss_cycle + 4) freq_at_loss = int32_t(int16_t(h.dut->tr_freq));
    if (lost && v < 11000 && loss_cycle >= 0 && c > loss_cycle + 4 && int32_t(int16_t(h.dut->tr_freq)) != freq_at_loss)
      freq_held_loss = false;
    if (v > 11000 && lost && h.dut->tr_lock) relocked = true;
  };
  RunStats st = run(h, model, mod, 16000, ctl, 0.0, 21, hook);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && locked_before && freq_held && lost && freq_held_loss &&
            relocked;
  char text[200];
  std::snprintf(text, sizeof text,
                ", locked before freewheel %d, freq held in freewheel %d, loss %d, freq held in holdover %d, relock %d",
                locked_before, freq_held, lost, freq_held_loss, relocked);
  report("lock_loss_freewheel", ok, stats_text(st, h, model) + text);
}

// A CW on both polarizations has no clock tone, and the lock must never rise on it
void test_no_clock_tone(Vtg_tr* dut, const std::vector<Vec>& rec, const char* name) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  int64_t largest = 0;
  auto hook = [&](long, long, Controls&) { largest = std::max(largest, model.magnitude >> 2); };
  RunStats st = run(h, model, rec, long(rec.size()) + long(rec.size()) / 1000 + 8, ctl, 0.0, 91, hook);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && st.lock_cycle < 0;
  char text[160];
  std::snprintf(text, sizeof text, ", lock rose at cycle %ld, largest M/4 %lld", st.lock_cycle,
                static_cast<long long>(largest));
  report(name, ok, stats_text(st, h, model) + text);
}

// Warm restart after a loss of signal that came while the lock was already down: a dead input,
// then a freewheel command under which the signal returns. The lock must stay down for 256
// vectors after the command ends, and then rise on the signal.
void test_warm_restart(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  const long freewheel_from = 600, signal_from = 1000, freewheel_to = 1050, warm = 256;
  std::vector<Vec> mod(rec.begin(), rec.begin() + std::min<size_t>(rec.size(), 6000));
  for (long v = 0; v < signal_from && v < long(mod.size()); v++) {
    for (int k = 0; k < g_ns; k++) {
      mod[v].x[k] = Cplx();
      mod[v].y[k] = Cplx();
    }
  }
  long first_lock = -1;
  auto hook = [&](long, long v, Controls& c2) {
    c2.freewheel = v >= freewheel_from && v < freewheel_to;
    if (first_lock < 0 && h.dut->tr_lock) first_lock = v;
  };
  RunStats st = run(h, model, mod, 6100, ctl, 0.0, 31, hook);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && first_lock >= freewheel_to + warm && h.dut->tr_lock;
  char text[160];
  std::snprintf(text, sizeof text, ", command ends at vector %ld, lock rose at vector %ld, locked at the end %d",
                freewheel_to, first_lock, int(h.dut->tr_lock));
  report("warm_restart", ok, stats_text(st, h, model) + text);
}

// A loss of signal while locked: the input goes dead under a freewheel command for 4,000 vectors
// and returns on the same clock. The NCO runs on the mean frequency through the loss, so the
// symbol instants it lays out as the signal returns may drift by at most 0.15 sample from those
// laid out as the command began, well inside the half sample to the unstable point of Q. On the
// last integrator value the loop noise at 12 dB (thousands of LSB at NS = 8) would move them by a
// large part of a symbol.
void test_los_phase(Vtg_tr* dut, const std::vector<Vec>& rec, double delay, const char* name) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  Model model(g_ns);
  const long dead_from = 16000, dead_to = 20000, span = 30;
  std::vector<Vec> mod(rec.begin(), rec.begin() + std::min<size_t>(rec.size(), dead_to + 100));
  for (long v = dead_from; v < dead_to && v < long(mod.size()); v++) {
    for (int k = 0; k < g_ns; k++) {
      mod[v].x[k] = Cplx();
      mod[v].y[k] = Cplx();
    }
  }
  bool locked_before = false;
  size_t marks[4] = {};
  int32_t freq_before = 0, freq_held = 0;
  auto hook = [&](long, long v, Controls& c2) {
    c2.freewheel = v >= dead_from - 10 && v < dead_to + span;
    if (v == dead_from - 11) {
      locked_before = h.dut->tr_lock;
      freq_before = int32_t(int16_t(h.dut->tr_freq));
    }
    if (v == dead_from + 10) freq_held = int32_t(int16_t(h.dut->tr_freq));
    if (v == dead_from) marks[0] = model.position.size();
    if (v == dead_from + span) marks[1] = model.position.size();
    if (v == dead_to) marks[2] = model.position.size();
    if (v == dead_to + span) marks[3] = model.position.size();
  };
  RunStats st = run(h, model, mod, dead_to + 200, ctl, 0.0, 33, hook);
  auto mean_offset = [&](size_t from, size_t to) {
    double sum = 0.0;
    for (size_t k = from; k < to; k++) {
      double phase = model.position[k] / 2.0 * (1.0 + 200e-6) + delay;
      sum += 2.0 * (phase - std::floor(phase + 0.5));
    }
    return to > from ? sum / double(to - from) : 1e9;
  };
  double start = mean_offset(marks[0], marks[1]);
  double back = mean_offset(marks[2], marks[3]);
  double drift = back - start - 2.0 * std::floor((back - start + 1.0) / 2.0);
  bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && locked_before && std::fabs(drift) < 0.15;
  char text[200];
  std::snprintf(text, sizeof text,
                ", locked before %d, freq %d before and %d in freewheel, offset %.3f sample as the command began, "
                "%.3f at the return",
                int(locked_before), freq_before, freq_held, start, back);
  report(name, ok, stats_text(st, h, model) + text);
}

void test_restart(Vtg_tr* dut, const std::vector<Vec>& rec, bool use_reset) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  // Traffic, then a restart held for 3 cycles, then the record again from its start
  Model warmup(g_ns);
  run(h, warmup, rec, 1500, ctl, 0.0, 5, no_hook);
  if (use_reset) {
    h.dut->rst_n = 0;
  } else {
    h.dut->seq_restart = 1;
  }
  long flags = 0;
  for (int c = 0; c < 3; c++) {
    h.drive(c == 1, &rec[0]);
    h.tick();
    if (h.dut->tr_lock || h.dut->repack_fill || h.dut->out_valid) flags++;
  }
  h.dut->rst_n = 1;
  h.dut->seq_restart = 0;
  bool quiet = !h.dut->out_valid;
  h.out_pairs.clear();
  h.out_vector_suspect.clear();
  Model model(g_ns);
  RunStats st = run(h, model, rec, 3000, ctl, 0.0, 6, no_hook);
  // After a restart or a reset under traffic the unit must behave exactly as after the first
  // reset, starting with a vector in the first cycle after the command
  char text[100];
  std::snprintf(text, sizeof text, ", %ld flags during the command", flags);
  report(use_reset ? "reset_mid_traffic" : "restart", st.pair_errors == 0 && st.compared > 1000 && flags == 0 && quiet,
         stats_text(st, h, model) + text);
}

// Clock outside the supported range: +200 ppm without the ADC idle cycle, so nothing drains the
// surplus. Runs only on request, together with +tr_overflow_expected for the checker.
void test_overflow(Vtg_tr* dut, const std::vector<Vec>& rec) {
  Harness h(dut);
  Controls ctl;
  h.controls(ctl);
  h.reset();
  long first_overflow = -1, lock_after = 0, over_depth = 0;
  int depth = 5 * (g_ns / 2) / 2 + 8;
  for (long c = 0; c < 20000 && c < long(rec.size()); c++) {
    h.drive(true, &rec[c]);
    bool pulse_before = h.dut->repack_overflow;
    h.tick();
    if (pulse_before && h.dut->tr_lock) lock_after++;
    if (h.dut->repack_fill > depth) over_depth++;
    if (first_overflow < 0 && h.dut->repack_overflow) first_overflow = c;
  }
  char text[200];
  std::snprintf(text, sizeof text, "first overflow at cycle %ld, %ld pulses, %ld locks right after a pulse, %ld fills past %d",
                first_overflow, h.overflow, lock_after, over_depth, depth);
  report("overflow_out_of_range", first_overflow > 0 && lock_after == 0 && over_depth == 0, text);
}

// The determinant over a grid of DGD, principal state and PDL: lock, the loop's zero at the
// principal-state midpoint (either half symbol) and the magnitude of Q against its expectation,
// which gen.py derives from the specification's tone formulas and the pulse
void test_grid(Vtg_tr* dut) {
  std::ifstream list("tr_grid.txt");
  if (!list) {
    report("determinant_grid", false, "missing tr_grid.txt from gen.py");
    return;
  }
  std::string name, state;
  double dgd, pdl, q_re, q_im, sum_tone;
  int points = 0, good = 0;
  double worst_ratio = 1.0, worst_offset = 0.0;
  std::string worst_name;
  while (list >> name >> dgd >> state >> pdl >> q_re >> q_im >> sum_tone) {
    long nvec = 0;
    std::vector<Vec> rec = load_record(name, nvec);
    Harness h(dut);
    Controls ctl;
    h.controls(ctl);
    h.reset();
    Model model(g_ns);
    double coherent_sum = 0.0;
    long coherent_count = 0;
    long half = long(rec.size()) / 2;
    auto measure = [&](long, long v, Controls&) {
      if (v > half) {
        coherent_sum += double(model.coherent >> 6);
        coherent_count++;
      }
    };
    RunStats st = run(h, model, rec, long(rec.size()) + long(rec.size()) / 1000 + 8, ctl, 0.0, 81, measure);
    double offset = 0.0;
    long count = 0;
    for (size_t k = model.position.size() / 2; k < model.position.size(); k++) {
      double error = 2.0 * (model.position[k] / 2.0 - std::floor(model.position[k] / 2.0 + 0.5));
      offset += error - std::floor(error + 0.5);
      count++;
    }
    offset = count ? offset / count : 1.0;
    double jitter = 0.0;
    for (size_t k = model.position.size() / 2; k < model.position.size(); k++) {
      double error = 2.0 * (model.position[k] / 2.0 - std::floor(model.position[k] / 2.0 + 0.5));
      error -= std::floor(error + 0.5);
      jitter += (error - offset) * (error - offset);
    }
    jitter = count ? std::sqrt(jitter / count) : 1.0;
    double reference = std::hypot(q_re, q_im);
    double ratio = coherent_count ? coherent_sum / coherent_count / reference : 0.0;
    // Tolerance: 25% on Q and 0.1 sample on the zero. The data of one record scatter the smoothed
    // Q by about 5% (one sigma over the last 8,000 vectors), and the loop's jitter takes about 6%
    // off it, so the band holds more than three sigma below and six above.
    bool ok = st.pair_errors == 0 && st.suspect_errors == 0 && st.lock_cycle >= 0 && h.dut->tr_lock &&
              ratio > 0.75 && ratio < 1.25 && std::fabs(offset) < 0.1;
    points++;
    good += ok;
    if (!ok || std::fabs(ratio - 1.0) > std::fabs(worst_ratio - 1.0)) {
      if (!ok || worst_name.empty() || std::fabs(ratio - 1.0) > std::fabs(worst_ratio - 1.0)) {
        worst_ratio = ratio;
        worst_offset = offset;
        worst_name = name;
      }
    }
    std::printf("  %s %s: lock %d, Q %.3g against %.3g (ratio %.3f), offset %.3f sample, %.3f sample RMS, %ld data errors\n",
                ok ? "pass" : "FAIL", name.c_str(), int(h.dut->tr_lock),
                coherent_count ? coherent_sum / coherent_count : 0.0, reference, ratio, offset, jitter, st.pair_errors);
  }
  char text[200];
  std::snprintf(text, sizeof text, "%d of %d points, furthest Q ratio %.2f at %s (offset %.3f sample)", good, points,
                worst_ratio, worst_name.c_str(), worst_offset);
  report("determinant_grid", points == 32 && good == points, text);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "all";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+ns=", 0) == 0) g_ns = std::stoi(arg.substr(4));
    if (arg.rfind("+kp=", 0) == 0) g_kp = std::stoi(arg.substr(4));
    if (arg.rfind("+ki=", 0) == 0) g_ki = std::stoi(arg.substr(4));
    if (arg.rfind("+lock_on=", 0) == 0) g_lock_on = std::stoi(arg.substr(9));
    if (arg.rfind("+lock_off=", 0) == 0) g_lock_off = std::stoi(arg.substr(10));
  }
  long nvec = 0;
  std::vector<Vec> plus = load_record("plus", nvec);
  std::vector<Vec> minus = load_record("minus", nvec);
  std::vector<Vec> zero = load_record("zero", nvec);
  std::vector<Vec> noisy = load_record("noisy", nvec);
  std::vector<Vec> rotated = load_record("rotated", nvec);
  std::vector<Vec> slip = load_record("slip", nvec);
  std::vector<Vec> tone = load_record("tone", nvec);
  std::vector<Vec> tone_quiet = load_record("tone_quiet", nvec);
  std::vector<Vec> rank_one = load_record("rank_one", nvec);
  if (plus.empty() || minus.empty() || zero.empty() || noisy.empty() || rotated.empty() || slip.empty() ||
      tone.empty() || tone_quiet.empty() || rank_one.empty()) {
    std::printf("missing stimulus from gen.py\n0 passed, 1 failed\n");
    return 1;
  }
  Vtg_tr* dut = new Vtg_tr;
  dut->clk = 0;
  dut->rst_n = 0;
  dut->seq_restart = 0;
  dut->eval();
  auto want = [&](const char* name) { return test == "all" || test == name; };
  if (want("interp")) test_interpolation(dut, plus);
  if (want("ppm")) {
    test_ppm(dut, plus, "plus200", 0.0, 200.0, 0.37);
    test_ppm(dut, minus, "minus200", 0.0, -200.0, 0.81);
  }
  if (want("noise")) test_noise(dut, noisy);
  if (want("rotation")) test_rotation(dut, rotated);
  if (want("slip")) test_clock_step(dut, slip);
  if (want("bubbles")) test_bubbles(dut, zero);
  if (want("centroid")) test_centroid_term(dut, plus);
  if (want("lock")) test_lock_loss_freewheel(dut, plus);
  if (want("tone")) {
    test_no_clock_tone(dut, tone, "no_clock_tone");
    test_no_clock_tone(dut, tone_quiet, "no_clock_tone_quiet");
  }
  if (want("warm")) test_warm_restart(dut, zero);
  if (want("los")) {
    test_los_phase(dut, noisy, 0.23, "los_phase");
    test_los_phase(dut, plus, 0.37, "los_phase_clean");
  }
  if (want("grid")) test_grid(dut);
  if (want("restart")) {
    test_restart(dut, zero, false);
    test_restart(dut, zero, true);
  }
  if (test == "overflow") test_overflow(dut, plus);
  if (test == "rank_one") test_rank_one(dut, rank_one);
  dut->final();
  delete dut;
  return unit::summary("tg_tr");
}
