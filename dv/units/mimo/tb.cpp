// tg_mimo unit testbench
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtg_mimo.h"
#include "Vtg_mimo___024root.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using namespace unit;

constexpr int kTaps = 15;
constexpr int kCoef = 4 * kTaps * 2;
constexpr int kAccBits = 24;
constexpr int kFrac = 10;
constexpr int kLatency = 5;

// One input vector: [pol][lane][re, im]
struct Vector {
  std::vector<int> data;
  bool suspect = false;
};

// One output vector and the status seen with it
struct Output {
  std::vector<int> data;  // [pol][lane][re, im]
  bool suspect = false;
  bool lock = false;
  int centroid = 0;
};

struct Commands {
  bool taps_reset = false;
  bool hold = false;
  bool center_en = false;
  bool y_restart = false;
  bool mucma_en = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, int ns) : top_(new Vtg_mimo{context}), ns_(ns), nsym_(ns / 2) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->in_suspect = 0;
    top_->cfg_mode = 0;
    top_->cfg_mu_shift = 4;
    top_->cfg_cma_r2 = 32768;
    top_->cfg_rde_r2 = 0;
    top_->cfg_step_min = 0;
    top_->cfg_step_max = 0;
    top_->cfg_center_thresh = 24;
    top_->cfg_mucma_gamma = 64;
    top_->cfg_lock_thresh = 1000;
    apply(Commands{});
    top_->eval();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Vtg_mimo* top() { return top_; }
  int ns() const { return ns_; }
  int nsym() const { return nsym_; }

  void tick() {
    // settle the inputs while the clock is low, so the clock-gate latches see them
    top_->eval();
    bool data_edge = top_->rootp->tg_mimo__DOT__valid_q;
    top_->contextp()->timeInc(1);
    top_->clk = 1;
    top_->eval();
    top_->contextp()->timeInc(1);
    top_->clk = 0;
    top_->eval();
    if (assert_pause_ < 0 && data_edge) assert_pause_ = 3;
    if (assert_pause_ > 0 && --assert_pause_ == 0) top_->contextp()->assertOn(true);
    if (top_->tap_saturated) saturations_++;
    if (top_->out_valid) {
      Output out;
      out.data.resize(2 * nsym_ * 2);
      const uint32_t* x = top_->out_x_data.data();
      const uint32_t* y = top_->out_y_data.data();
      for (int n = 0; n < nsym_; n++) {
        out.data[(0 * nsym_ + n) * 2] = int(get_signed_bits(x, n * 24, 12));
        out.data[(0 * nsym_ + n) * 2 + 1] = int(get_signed_bits(x, n * 24 + 12, 12));
        out.data[(1 * nsym_ + n) * 2] = int(get_signed_bits(y, n * 24, 12));
        out.data[(1 * nsym_ + n) * 2 + 1] = int(get_signed_bits(y, n * 24 + 12, 12));
      }
      out.suspect = top_->out_suspect;
      out.lock = top_->mimo_lock;
      out.centroid = int(int8_t(top_->mimo_centroid));
      outputs_.push_back(out);
    }
  }

  void reset() {
    top_->rst_n = 0;
    top_->in_valid = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    outputs_.clear();
    saturations_ = 0;
  }

  void apply(const Commands& c) {
    top_->seq_taps_reset = c.taps_reset;
    top_->seq_hold = c.hold;
    top_->seq_center_en = c.center_en;
    top_->seq_y_restart = c.y_restart;
    top_->seq_mucma_en = c.mucma_en;
  }

  void drive(const Vector& v) {
    uint32_t* x = top_->in_x_data.data();
    uint32_t* y = top_->in_y_data.data();
    for (int s = 0; s < ns_; s++) {
      set_bits(x, s * 24, 12, v.data[(0 * ns_ + s) * 2]);
      set_bits(x, s * 24 + 12, 12, v.data[(0 * ns_ + s) * 2 + 1]);
      set_bits(y, s * 24, 12, v.data[(1 * ns_ + s) * 2]);
      set_bits(y, s * 24 + 12, 12, v.data[(1 * ns_ + s) * 2 + 1]);
    }
    top_->in_suspect = v.suspect;
    top_->in_valid = 1;
    tick();
    top_->in_valid = 0;
  }

  void idle(int cycles) {
    top_->in_valid = 0;
    for (int i = 0; i < cycles; i++) tick();
  }

  void set_corr(const std::vector<int>& corr) {
    uint32_t* w = top_->mucma_corr.data();
    for (int i = 0; i < 14; i++) set_bits(w, i * 16, 16, corr[i]);
  }

  // Tap accumulators, [filter][tap][re, im]
  std::vector<int64_t> read_acc() {
    std::vector<int64_t> acc(kCoef);
    for (int i = 0; i < kCoef; i++) {
      acc[i] = sign_extend(top_->rootp->tg_mimo__DOT__u_taps__DOT__acc_reg[i], kAccBits);
    }
    return acc;
  }

  // Forced taps reach the tap wires only at the next valid vector, which breaks the checker's
  // tap-stability rules there, so assertions are off until two cycles after it
  void write_acc(const std::vector<int64_t>& acc) {
    top_->contextp()->assertOn(false);
    assert_pause_ = -1;
    // The accumulators, their next values and the tap wires are all written, because the
    // simulation only recomputes derived values when the design itself changes a register
    auto* root = top_->rootp;
    for (int i = 0; i < kCoef; i++) {
      root->tg_mimo__DOT__u_taps__DOT__acc_reg[i] = uint32_t(acc[i]) & 0xFFFFFFu;
      root->tg_mimo__DOT__u_taps__DOT__acc_next[i] = uint32_t(acc[i]) & 0xFFFFFFu;
      set_bits(root->tg_mimo__DOT__taps.data(), i * 14, 14, acc[i] >> kFrac);
    }
    top_->eval();
    // The filters multiply by copies of the taps that load on the tap clock, so three idle
    // cycles with the taps held carry the written values into them before the next vector
    const uint8_t hold = top_->seq_hold;
    const uint8_t valid = top_->in_valid;
    top_->seq_hold = 1;
    top_->in_valid = 0;
    for (int i = 0; i < 3; i++) tick();
    top_->seq_hold = hold;
    top_->in_valid = valid;
    top_->eval();
  }

  std::vector<Output>& outputs() { return outputs_; }
  int saturations() const { return saturations_; }

 private:
  Vtg_mimo* top_;
  int ns_;
  int nsym_;
  std::vector<Output> outputs_;
  int saturations_ = 0;
  int assert_pause_ = 0;
};

std::vector<int> taps_of(const std::vector<int64_t>& acc) {
  std::vector<int> taps(kCoef);
  for (int i = 0; i < kCoef; i++) taps[i] = int(acc[i] >> kFrac);
  return taps;
}

int clip12(int64_t v) { return int(std::max<int64_t>(-2047, std::min<int64_t>(2047, v))); }

// Output block u from input vectors u-1, u, u+1 with 14-bit taps
std::vector<int> fir_reference(const std::vector<Vector>& in, int u, const std::vector<int>& taps, int ns) {
  int nsym = ns / 2;
  std::vector<int> out(2 * nsym * 2);
  auto sample = [&](int pol, int s, int comp) {
    int vec = u;
    if (s < 0) {
      vec = u - 1;
      s += ns;
    } else if (s >= ns) {
      vec = u + 1;
      s -= ns;
    }
    return int64_t(in[vec].data[(pol * ns + s) * 2 + comp]);
  };
  for (int p = 0; p < 2; p++) {
    for (int n = 0; n < nsym; n++) {
      int64_t re = 0;
      int64_t im = 0;
      for (int f = 0; f < 2; f++) {
        for (int k = 0; k < kTaps; k++) {
          int idx = ((2 * p + f) * kTaps + k) * 2;
          int64_t hr = taps[idx];
          int64_t hi = taps[idx + 1];
          int s = 2 * n + 7 - k;
          int64_t vr = sample(f, s, 0);
          int64_t vi = sample(f, s, 1);
          re += hr * vr - hi * vi;
          im += hr * vi + hi * vr;
        }
      }
      out[(p * nsym + n) * 2] = clip12((re + 2048) >> 12);
      out[(p * nsym + n) * 2 + 1] = clip12((im + 2048) >> 12);
    }
  }
  return out;
}

int centroid_reference(const std::vector<int>& taps) {
  int64_t energy[kTaps] = {};
  for (int f = 0; f < 4; f++) {
    for (int k = 0; k < kTaps; k++) {
      for (int c = 0; c < 2; c++) {
        int64_t a = taps[(f * kTaps + k) * 2 + c] >> 2;
        energy[k] += a * a;
      }
    }
  }
  int64_t num = 0;
  int64_t den = 0;
  for (int k = 0; k < kTaps; k++) {
    num += (k - 7) * energy[k];
    den += energy[k];
  }
  if (den == 0) return 0;
  int64_t q = std::min<int64_t>(127, (16 * std::llabs(num)) / den);
  return num < 0 ? int(-q) : int(q);
}

Vector random_vector(std::mt19937& rng, int ns, bool full_scale) {
  Vector v;
  v.data.resize(2 * ns * 2);
  std::uniform_int_distribution<int> uniform(-2048, 2047);
  std::normal_distribution<double> normal(0.0, 512.0);
  for (auto& d : v.data) {
    d = full_scale ? uniform(rng) : int(std::max(-2048.0, std::min(2047.0, std::round(normal(rng)))));
  }
  return v;
}

Vector stimulus_vector(const std::vector<int16_t>& stim, int i, int ns) {
  Vector v;
  v.data.assign(stim.begin() + size_t(i) * 2 * ns * 2, stim.begin() + size_t(i + 1) * 2 * ns * 2);
  return v;
}

std::vector<int64_t> random_acc(std::mt19937& rng, int range) {
  std::uniform_int_distribution<int64_t> dist(-int64_t(range), int64_t(range) - 1);
  std::vector<int64_t> acc(kCoef);
  for (auto& a : acc) a = dist(rng);
  return acc;
}

// Expected Y taps from the X taps after a restart
bool y_rule_holds(const std::vector<int64_t>& acc, const std::vector<int64_t>& source, int* bad) {
  auto negate = [](int64_t t) { return t == -8192 ? 8191 : -t; };
  auto x = taps_of(source);
  *bad = 0;
  for (int k = 0; k < kTaps; k++) {
    int m = kTaps - 1 - k;
    int64_t yy_re = x[(0 * kTaps + m) * 2];
    int64_t yy_im = negate(x[(0 * kTaps + m) * 2 + 1]);
    int64_t yx_re = negate(x[(1 * kTaps + m) * 2]);
    int64_t yx_im = x[(1 * kTaps + m) * 2 + 1];
    if (acc[(3 * kTaps + k) * 2] != yy_re * 1024) (*bad)++;
    if (acc[(3 * kTaps + k) * 2 + 1] != yy_im * 1024) (*bad)++;
    if (acc[(2 * kTaps + k) * 2] != yx_re * 1024) (*bad)++;
    if (acc[(2 * kTaps + k) * 2 + 1] != yx_im * 1024) (*bad)++;
  }
  return *bad == 0;
}

double block_error(const Output& out, int nsym) {
  double sum = 0;
  for (int i = 0; i < 2 * nsym; i++) {
    double re = out.data[2 * i] / 512.0;
    double im = out.data[2 * i + 1] / 512.0;
    double e = re * re + im * im - 2.0;
    sum += e * e;
  }
  return sum / (2 * nsym);
}


// Software source monitor for the MUCMA test: windowed c(d) of the outputs, scaled as tg_srcmon
struct Monitor {
  int nsym;
  int window;
  std::vector<std::complex<double>> xs;
  std::vector<std::complex<double>> ys;
  size_t start = 0;

  void add(const Output& out) {
    for (int n = 0; n < nsym; n++) {
      xs.emplace_back(out.data[n * 2], out.data[n * 2 + 1]);
      ys.emplace_back(out.data[(nsym + n) * 2], out.data[(nsym + n) * 2 + 1]);
    }
  }

  // Largest correlation coefficient over lags -3..3 of the symbols from lo to hi (the end when 0)
  double rho_from(size_t lo, size_t hi = 0) const {
    hi = hi ? std::min(hi, xs.size()) : xs.size();
    lo = std::max<size_t>(lo, 3);
    double px = 0;
    double py = 0;
    for (size_t n = lo; n < hi; n++) {
      px += std::norm(xs[n]);
      py += std::norm(ys[n]);
    }
    double rho = 0;
    for (int d = -3; d <= 3; d++) {
      std::complex<double> c = 0;
      for (size_t n = lo; n + 3 < hi; n++) c += xs[n] * std::conj(ys[n - d]);
      rho = std::max(rho, std::abs(c) / std::sqrt(px * py));
    }
    return rho;
  }

  // c(d) per symbol in units of 32 LSB^2, and the largest correlation coefficient
  bool ready() const { return xs.size() >= start + size_t(window * nsym) + 3; }
  std::vector<int> take(double* rho) {
    size_t lo = start + 3;
    size_t hi = start + size_t(window * nsym);
    std::vector<int> corr(14);
    double px = 0;
    double py = 0;
    for (size_t n = lo; n < hi; n++) {
      px += std::norm(xs[n]);
      py += std::norm(ys[n]);
    }
    *rho = 0;
    for (int d = -3; d <= 3; d++) {
      std::complex<double> c = 0;
      for (size_t n = lo; n < hi; n++) c += xs[n] * std::conj(ys[n - d]);
      *rho = std::max(*rho, std::abs(c) / std::sqrt(px * py));
      c /= double(hi - lo) * 32.0;
      corr[2 * (d + 3)] = int(std::max(-32768.0, std::min(32767.0, std::floor(c.real() + 0.5))));
      corr[2 * (d + 3) + 1] = int(std::max(-32768.0, std::min(32767.0, std::floor(c.imag() + 0.5))));
    }
    start = hi;
    return corr;
  }
};

// Runs the stimulus with a bubble pattern and scheduled commands; returns the outputs
std::vector<Output> run_pattern(Bench& bench, const std::vector<int16_t>& stim, int vectors, double bubble_rate,
                                uint32_t seed, bool with_corr) {
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  bench.top()->cfg_center_thresh = 24;
  std::vector<int> corr = {900, -400, 300, 200, -1500, 800, 2500, -600, 100, 50, -300, 700, 0, -200};
  bench.set_corr(with_corr ? corr : std::vector<int>(14, 0));
  bench.reset();
  for (int i = 0; i < vectors; i++) {
    Commands c;
    c.center_en = i < 200;
    c.mucma_en = i >= 100 && i < 500;
    c.y_restart = i == 400 || i == 401;
    c.hold = i >= 600 && i < 640;
    bench.apply(c);
    Vector v = stimulus_vector(stim, i, bench.ns());
    v.suspect = (i % 37) == 5;
    bench.drive(v);
    while (uni(rng) < bubble_rate) bench.idle(1 + int(uni(rng) * 3));
  }
  bench.apply(Commands{});
  bench.idle(4);
  return bench.outputs();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  int ns = 8;
  uint32_t seed = 1;
  std::string test = "all";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+ns=", 0) == 0) ns = std::atoi(arg.c_str() + 4);
    if (arg.rfind("+seed=", 0) == 0) seed = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
  }
  auto want = [&](const char* name) { return test == "all" || test == name; };
  auto params = load_params("mimo_params.txt");
  auto stim = load<int16_t>("mimo_cma_in.bin");
  const int stim_vectors = int(params["vectors"]);
  const int nsym = ns / 2;

  Bench bench(context.get(), ns);
  std::mt19937 rng(seed);

  // FIR bit-exact against the formula with forced random taps
  if (want("fir")) {
    bench.reset();
    Commands hold;
    hold.hold = true;
    bench.apply(hold);
    bench.idle(2);
    int mismatches = 0;
    int checked = 0;
    for (int round = 0; round < 3; round++) {
      int range = round == 0 ? (1 << 23) : (round == 1 ? (1 << 21) : (1 << 19));
      auto acc = random_acc(rng, range);
      bench.idle(4);
      bench.write_acc(acc);
      auto taps = taps_of(bench.read_acc());
      bench.outputs().clear();
      std::vector<Vector> in;
      std::uniform_real_distribution<double> uni(0.0, 1.0);
      const int vectors = 120;
      for (int i = 0; i < vectors; i++) {
        Vector v = random_vector(rng, ns, round == 0 || (i % 3) == 0);
        v.suspect = uni(rng) < 0.2;
        in.push_back(v);
        bench.drive(v);
        while (uni(rng) < 0.3) bench.idle(1 + int(uni(rng) * 4));
      }
      auto& outs = bench.outputs();
      for (size_t m = kLatency + 1; m < outs.size(); m++) {
        int u = int(m) - kLatency;
        if (u + 1 >= vectors) break;
        auto ref = fir_reference(in, u, taps, ns);
        checked++;
        if (ref != outs[m].data) {
          if (mismatches < 3) {
            std::printf("  block %d:", u);
            for (size_t i = 0; i < ref.size(); i++) std::printf(" %d/%d", ref[i], outs[m].data[i]);
            std::printf("\n");
          }
          mismatches++;
        }
        bool suspect = in[u - 1].suspect || in[u].suspect || in[u + 1].suspect || !outs[m].lock;
        if (suspect != outs[m].suspect) mismatches++;
      }
      if (bench.read_acc() != acc) mismatches++;
    }
    report("fir_exact", mismatches == 0 && checked > 300,
           format("%d blocks checked, %d mismatches", checked, mismatches));
  }

  // Identical outputs for two bubble patterns, adaptation, MUCMA, centering and restart active
  if (want("bubble")) {
    const int vectors = std::min(stim_vectors, 800);
    auto a = run_pattern(bench, stim, vectors, 0.0, seed, true);
    auto b = run_pattern(bench, stim, vectors, 0.45, seed + 7, true);
    int diffs = 0;
    size_t count = std::min(a.size(), b.size());
    for (size_t m = kLatency + 1; m < count; m++) {
      if (a[m].data != b[m].data || a[m].suspect != b[m].suspect || a[m].lock != b[m].lock ||
          a[m].centroid != b[m].centroid) {
        diffs++;
      }
    }
    bool same_count = a.size() == b.size() && int(a.size()) == vectors;
    report("bubble_independent", diffs == 0 && same_count,
           format("%zu and %zu outputs, %d differing vectors", a.size(), b.size(), diffs));
  }

  // CMA convergence against the double-precision reference, with the fixed step and per-tap steps
  for (int stepped = 0; stepped < 2; stepped++) {
    if (!(stepped == 0 ? want("cma") : want("step"))) continue;
    auto ref_error = load<double>(stepped ? "mimo_step_ref.bin" : "mimo_cma_ref.bin");
    const std::string tag = stepped ? "step" : "cma";
    bench.top()->cfg_step_min = stepped ? params["step_min"] : 0;
    bench.top()->cfg_step_max = stepped ? params["step_max"] : 0;
    bench.top()->cfg_mu_shift = params["mu_shift"];
    bench.top()->cfg_lock_thresh = 1000;
    bench.set_corr(std::vector<int>(14, 0));
    bench.reset();
    std::uniform_real_distribution<double> uni(0.0, 1.0);
    for (int i = 0; i < stim_vectors; i++) {
      bench.drive(stimulus_vector(stim, i, ns));
      if (uni(rng) < 0.1) bench.idle(1);
    }
    bench.idle(4);
    auto& outs = bench.outputs();
    std::vector<double> rtl(stim_vectors, NAN);
    for (size_t m = kLatency + 1; m < outs.size(); m++) rtl[m - kLatency] = block_error(outs[m], nsym);
    auto tail_mean = [&](const std::vector<double>& e) {
      double sum = 0;
      int n = 0;
      for (int u = stim_vectors * 3 / 4; u < stim_vectors - kLatency - 2; u++) {
        sum += e[u];
        n++;
      }
      return sum / n;
    };
    auto settle = [&](const std::vector<double>& e, double level) {
      const int window = 64;
      for (int u = 1; u + window < stim_vectors - kLatency - 2; u++) {
        double sum = 0;
        for (int w = 0; w < window; w++) sum += e[u + w];
        if (sum / window < level) return u;
      }
      return stim_vectors;
    };
    double ref_final = tail_mean(ref_error);
    double rtl_final = tail_mean(rtl);
    double level = 2.0 * ref_final;
    int ref_settle = settle(ref_error, level);
    int rtl_settle = settle(rtl, level);
    report(tag + "_final_error", rtl_final < 1.3 * ref_final && rtl_final > 0.7 * ref_final,
           format("rtl %.4f, reference %.4f", rtl_final, ref_final));
    report(tag + "_convergence", std::abs(rtl_settle - ref_settle) <= std::max(100, ref_settle * 3 / 10),
           format("below %.3f after %d blocks, reference %d", level, rtl_settle, ref_settle));
    bool locked = !outs.empty() && outs.back().lock && !outs.back().suspect;
    report(tag + "_lock", locked && bench.saturations() == 0,
           format("lock %d, suspect %d, %d saturations", int(!outs.empty() && outs.back().lock),
                  int(!outs.empty() && outs.back().suspect), bench.saturations()));

    // a zero threshold makes the release level zero, so the lock must drop and every block be flagged
    if (!stepped) {
      bench.top()->cfg_lock_thresh = 0;
      size_t first = outs.size();
      for (int i = stim_vectors - 64; i < stim_vectors; i++) bench.drive(stimulus_vector(stim, i, ns));
      bench.idle(4);
      int held = 0;
      int checked = 0;
      for (size_t m = first + 16; m < outs.size(); m++) {
        checked++;
        held += outs[m].lock || !outs[m].suspect;
      }
      report("cma_lock_release", held == 0 && checked > 32,
             format("%d of %d blocks locked or unflagged after the threshold drop", held, checked));
      bench.top()->cfg_lock_thresh = 1000;
    }
      bench.top()->cfg_step_min = 0;
    bench.top()->cfg_step_max = 0;
  }

  // Acquisition gear of the fixed step. Unlocked, the exponent is sh - 4 - log2(NSYM/4) but not
  // below 8: a run that never locks (threshold 0) at the default sh equals one at sh = 8, where the
  // floor leaves no gear. After the lock rises the gear falls by one every 2,048 vectors: a run
  // whose threshold opens at vector V equals an unlocked run whose exponent rises by one at
  // V + 2,049, V + 4,097 and V + 6,145. The comparison ends before the unlocked run reaches the
  // end of its acquisition window at 8,192 vectors, where it would restart its taps. The stimulus
  // repeats after its last vector.
  if (want("gear")) {
    const int log_lanes = nsym >= 8 ? int(std::log2(nsym / 4)) : 0;
    const int shift = 12 + log_lanes;
    const int fall = 2048;
    const int open_at = 700;
    const int vectors = open_at + 3 * fall + 400;
    bench.top()->cfg_step_min = 0;
    bench.top()->cfg_step_max = 0;
    bench.set_corr(std::vector<int>(14, 0));
    bench.apply(Commands{});
    auto run_gear = [&](int count, std::function<void(int)> setup, std::vector<int64_t>* acc_out, int* locked_at) {
      bench.reset();
      *locked_at = -1;
      for (int i = 0; i < count; i++) {
        setup(i);
        bench.drive(stimulus_vector(stim, i % stim_vectors, ns));
        if (*locked_at < 0 && bench.top()->mimo_lock) *locked_at = i;
      }
      bench.idle(4);
      *acc_out = bench.read_acc();
      // the first outputs after the reset still hold the window of the run before
      std::vector<std::vector<int>> data;
      for (size_t m = kLatency + 1; m < bench.outputs().size(); m++) data.push_back(bench.outputs()[m].data);
      return data;
    };
    auto set = [&](int mu, int thresh) {
      bench.top()->cfg_mu_shift = mu;
      bench.top()->cfg_lock_thresh = thresh;
    };
    std::vector<int64_t> acc_a, acc_b, acc_d, acc_e;
    int lock_a, lock_b, lock_d, lock_e;
    const int short_run = 1600;
    auto a = run_gear(short_run, [&](int) { set(shift, 0); }, &acc_a, &lock_a);
    auto b = run_gear(short_run, [&](int) { set(8, 65535); }, &acc_b, &lock_b);
    bool same_ab = a == b && acc_a == acc_b;
    report("gear_acquire", same_ab && lock_a < 0 && lock_b >= 0 && lock_b < 40,
           format("unlocked at exponent %d %s locked at %d (lock at vectors %d and %d)", shift,
                  same_ab ? "equals" : "differs from", 8, lock_a, lock_b));
    auto d = run_gear(vectors, [&](int i) { set(shift, i < open_at ? 0 : 65535); }, &acc_d, &lock_d);
    auto e = run_gear(vectors, [&](int i) {
      int steps = i <= open_at ? 0 : std::min(3, (i - open_at - 1) / fall);
      set(shift + steps, 0);
    }, &acc_e, &lock_e);
    bool same_de = d == e && acc_d == acc_e;
    report("gear_falls", same_de && lock_d == open_at + 1 && lock_e < 0,
           format("lock at vector %d, %s the unlocked run whose exponent rises by one every %d vectors after it",
                  lock_d, same_de ? "equal to" : "differs from", fall));
    set(int(params["mu_shift"]), 1000);
  }

  // The first lock after a taps reset only within 8,192 adapting vectors, else a retry from the
  // next center start; later locks are free
  if (want("lock_window")) {
    const int window = 8192;
    bench.top()->cfg_mu_shift = int(params["mu_shift"]);
    bench.top()->cfg_step_min = 0;
    bench.top()->cfg_step_max = 0;
    bench.set_corr(std::vector<int>(14, 0));
    int vector = 0;
    bool last_lock = false;
    // Vectors from the stimulus; returns the first index of the run with mimo_lock high, or -1
    auto run = [&](int count, int thresh, const Commands& c) {
      bench.top()->cfg_lock_thresh = thresh;
      bench.apply(c);
      int locked_at = -1;
      for (int i = 0; i < count; i++) {
        bench.drive(stimulus_vector(stim, vector++ % stim_vectors, ns));
        if (locked_at < 0 && bench.top()->mimo_lock) locked_at = i;
      }
      last_lock = bench.top()->mimo_lock;
      return locked_at;
    };
    Commands reset_taps;
    reset_taps.taps_reset = true;
    Commands held;
    held.hold = true;

    // Center starts in 4044 units at tap 7, [xx, xy, yx, yy] as {re, im}: the spike, the spike
    // turned by 22.5 degrees about the circular axis and about the 45 degree axis
    const int64_t cosine = 3736, sine = 1548;
    const int64_t starts[3][4][2] = {{{4044, 0}, {0, 0}, {0, 0}, {4044, 0}},
                                     {{cosine, 0}, {sine, 0}, {-sine, 0}, {cosine, 0}},
                                     {{cosine, 0}, {0, sine}, {0, sine}, {cosine, 0}}};
    auto start_of = [&](const std::vector<int64_t>& acc) {
      for (int s = 0; s < 3; s++) {
        bool same = true;
        for (int f = 0; f < 4; f++) {
          for (int k = 0; k < kTaps; k++) {
            for (int c = 0; c < 2; c++) {
              int64_t want = k == 7 ? starts[s][f][c] * 1024 : 0;
              if (acc[(f * kTaps + k) * 2 + c] != want) same = false;
            }
          }
        }
        if (same) return s;
      }
      return -1;
    };

    // Each expiry of the window restarts the taps from the next start, within 40 vectors
    // (before the first update after the restart), and the starts cycle back to the spike
    bench.reset();
    int sequence[4];
    sequence[0] = start_of(bench.read_acc());
    run(window - 100, 0, Commands{});
    bool kept = start_of(bench.read_acc()) < 0;
    for (int r = 1; r < 4; r++) {
      run(r == 1 ? 120 : window, 0, Commands{});
      sequence[r] = start_of(bench.read_acc());
    }
    bool cycled = sequence[0] == 0 && sequence[1] == 1 && sequence[2] == 2 && sequence[3] == 0 && kept;
    report("lock_window_retry", cycled,
           format("starts %d %d %d %d at the retries, taps adapted before the first: %s", sequence[0], sequence[1],
                  sequence[2], sequence[3], kept ? "yes" : "no"));

    int late = (run(200, 0, Commands{}), run(400, 65535, Commands{}));
    run(2, 65535, reset_taps);
    int fresh = run(100, 65535, Commands{});
    report("lock_window_late", late >= 0 && late < 40 && fresh >= 0 && fresh < 40,
           format("lock %d vectors after the threshold opens past a retry, lock %d vectors after a taps reset", late,
                  fresh));

    run(window + 200, 0, Commands{});
    bool released = !last_lock;
    int again = run(100, 65535, Commands{});
    run(2, 65535, reset_taps);
    int held_run = (run(window + 200, 0, held), run(100, 65535, Commands{}));
    report("lock_window_relock", released && again >= 0 && again < 4 && held_run >= 0 && held_run < 40,
           format("relock %d vectors after a release past the window; after %d held vectors lock at %d", again,
                  window + 200, held_run));
    bench.apply(Commands{});
    bench.top()->cfg_lock_thresh = 1000;
  }

  // The lock metric steps its lane under MUCMA. Symbol 0 of every vector is a QPSK point on the
  // CMA radius and every other symbol is zero, so a metric kept on lane 0 falls to zero while the
  // other lanes hold an error of R. With all four symbols on the radius the lock must come.
  if (want("lock_lane")) {
    bench.reset();
    bench.top()->cfg_mu_shift = int(params["mu_shift"]);
    bench.top()->cfg_step_min = 0;
    bench.top()->cfg_step_max = 0;
    bench.top()->cfg_lock_thresh = 3072;
    bench.set_corr(std::vector<int>(14, 0));
    Commands c;
    c.hold = true;
    c.mucma_en = true;
    bench.apply(c);
    const int amplitude = 518;
    auto pattern = [&](int i, bool every_lane) {
      Vector v;
      v.data.assign(2 * ns * 2, 0);
      for (int pol = 0; pol < 2; pol++) {
        for (int m = 0; m < nsym; m++) {
          if (m != 0 && !every_lane) continue;
          int bits = (i * 7 + m * 3 + pol * 5) & 3;
          v.data[(pol * ns + 2 * m) * 2] = (bits & 1) ? amplitude : -amplitude;
          v.data[(pol * ns + 2 * m) * 2 + 1] = (bits & 2) ? amplitude : -amplitude;
        }
      }
      return v;
    };
    const int vectors = 4000;
    int lane_lock = -1;
    for (int i = 0; i < vectors; i++) {
      bench.drive(pattern(i, false));
      if (lane_lock < 0 && bench.top()->mimo_lock) lane_lock = i;
    }
    int full_lock = -1;
    for (int i = 0; i < vectors; i++) {
      bench.drive(pattern(i, true));
      if (full_lock < 0 && bench.top()->mimo_lock) full_lock = i;
    }
    report("lock_lane", lane_lock < 0 && full_lock >= 0,
           format("lock on lane 0 alone at vector %d (none expected), on every lane at vector %d", lane_lock,
                  full_lock));
    bench.apply(Commands{});
    bench.top()->cfg_lock_thresh = 1000;
  }

  // Y restart rule, with taps held and with X adapting
  if (want("yrestart")) {
    bench.reset();
    Commands c;
    c.hold = true;
    bench.apply(c);
    int bad_total = 0;
    for (int round = 0; round < 4; round++) {
      auto acc = random_acc(rng, round == 0 ? (1 << 23) : (1 << 21));
      if (round == 0) acc[(1 * kTaps + 3) * 2] = -(1 << 23);  // -8192 negates to 8191
      bench.write_acc(acc);
      c.y_restart = true;
      bench.apply(c);
      bench.idle(1);
      bench.drive(random_vector(rng, ns, false));
      bench.idle(2);
      c.y_restart = false;
      bench.apply(c);
      bench.idle(2);
      auto now = bench.read_acc();
      int bad = 0;
      y_rule_holds(now, now, &bad);
      for (int i = 0; i < 2 * kTaps * 2; i++) {
        if (now[i] != acc[i]) bad++;
      }
      bad_total += bad;
    }
    report("y_restart_held", bad_total == 0, format("%d wrong taps in 4 loads", bad_total));

    bench.reset();
    bench.apply(Commands{});
    for (int i = 0; i < 600; i++) bench.drive(stimulus_vector(stim, i, ns));
    // the load uses the X taps as they stand before the vector's own update
    c = Commands{};
    c.y_restart = true;
    bench.apply(c);
    bench.idle(2);
    auto before = bench.read_acc();
    bench.drive(stimulus_vector(stim, 600, ns));
    bench.idle(3);
    bench.apply(Commands{});
    auto loaded = bench.read_acc();
    int bad = 0;
    y_rule_holds(loaded, before, &bad);
    for (int i = 601; i < 700; i++) bench.drive(stimulus_vector(stim, i, ns));
    auto later = bench.read_acc();
    int x_changed = 0;
    for (int i = 0; i < 2 * kTaps * 2; i++) x_changed += later[i] != loaded[i];
    report("y_restart_adapting", bad == 0 && x_changed > 0,
           format("%d wrong taps, %d X tap values moved afterwards", bad, x_changed));
  }

  // Centering only while enabled, centroid formula
  if (want("center")) {
    bench.top()->cfg_center_thresh = 24;
    int errors = 0;
    int shifts = 0;
    std::string detail;
    for (int dir = 0; dir < 2; dir++) {
      bench.reset();
      Commands c;
      c.hold = true;
      bench.apply(c);
      std::vector<int64_t> acc(kCoef, 0);
      int main_tap = dir == 0 ? 11 : 3;
      acc[(0 * kTaps + main_tap) * 2] = 3000 << kFrac;
      acc[(0 * kTaps + main_tap - 1) * 2 + 1] = -1200 << kFrac;
      acc[(3 * kTaps + main_tap) * 2] = 2800 << kFrac;
      acc[(1 * kTaps + main_tap + 1) * 2] = 500 << kFrac;
      bench.write_acc(acc);
      auto taps = taps_of(acc);
      int expect = centroid_reference(taps);
      // disabled: centroid reported, taps never move
      for (int i = 0; i < 80; i++) {
        bench.drive(random_vector(rng, ns, false));
        if (bench.read_acc() != acc) errors++;
      }
      int reported = int(int8_t(bench.top()->mimo_centroid));
      if (reported != expect) errors++;
      detail += format("centroid %d (expected %d); ", reported, expect);
      // enabled: every change is an exact shift by two toward the center
      c.center_en = true;
      bench.apply(c);
      auto prev = acc;
      for (int i = 0; i < 80; i++) {
        bench.drive(random_vector(rng, ns, false));
        auto now = bench.read_acc();
        if (now != prev) {
          shifts++;
          int cen = centroid_reference(taps_of(prev));
          int step = cen > 0 ? 2 : -2;
          for (int f = 0; f < 4; f++) {
            for (int k = 0; k < kTaps; k++) {
              for (int comp = 0; comp < 2; comp++) {
                int src = k + step;
                int64_t want_value = (src >= 0 && src < kTaps) ? prev[(f * kTaps + src) * 2 + comp] : 0;
                if (now[(f * kTaps + k) * 2 + comp] != want_value) errors++;
              }
            }
          }
          prev = now;
        }
      }
      int final_centroid = centroid_reference(taps_of(prev));
      if (std::abs(final_centroid) > 24) errors++;
      detail += format("final %d; ", final_centroid);
      // disabled again with off-center taps: no shift
      c.center_en = false;
      bench.apply(c);
      bench.write_acc(acc);
      for (int i = 0; i < 80; i++) {
        bench.drive(random_vector(rng, ns, false));
        if (bench.read_acc() != acc) errors++;
      }
    }
    report("centering", errors == 0 && shifts == 4, format("%d shifts, %d errors, %s", shifts, errors, detail.c_str()));
  }


  // MUCMA pulls a Y output that has locked onto the X source back to the other source. The second
  // variant uses 256-symbol correlation windows and ends with plain CMA. After the copy, held
  // vectors flush the gradient pipeline, so that no update from before the copy reaches the
  // copied filters and the start is exactly singular. The final correlation is measured over the
  // last quarter of the run, where a single 64-symbol window would read about 0.2 on independent
  // sources, and the early one over its second eighth, so that Y must leave the X source at once.
  for (int variant = 0; variant < 2; variant++) {
    if (!(variant == 0 ? want("mucma") : want("mucma_off"))) continue;
    const int settle = 1000;
    const int flush = 48;
    const int run = std::min(stim_vectors - settle - flush - 10, 1800);
    bench.top()->cfg_mu_shift = params["mu_shift"];
    bench.top()->cfg_mucma_gamma = 64;
    bench.set_corr(std::vector<int>(14, 0));
    bench.reset();
    for (int i = 0; i < settle; i++) bench.drive(stimulus_vector(stim, i, ns));
    // copy the X filters into the Y filters, so both outputs carry the X source
    auto acc = bench.read_acc();
    for (int i = 0; i < 2 * kTaps * 2; i++) acc[2 * kTaps * 2 + i] = acc[i];
    double rho_final[2] = {0, 0};
    double rho_early[2] = {0, 0};
    double rho_start = 0;
    double y_error[2] = {0, 0};
    for (int mode = 0; mode < 2; mode++) {
      bench.write_acc(acc);
      bench.set_corr(std::vector<int>(14, 0));
      Commands c;
      c.hold = true;
      bench.apply(c);
      for (int i = 0; i < flush; i++) bench.drive(stimulus_vector(stim, settle + i, ns));
      c.hold = false;
      c.mucma_en = mode == 1;
      bench.apply(c);
      bench.outputs().clear();
      Monitor monitor{nsym, variant == 0 ? 16 : 64};
      size_t seen = 0;
      size_t last_quarter = 0;
      size_t first_eighth = 0;
      size_t first_quarter = 0;
      double rho = 0;
      double err = 0;
      int err_count = 0;
      for (int i = 0; i < run; i++) {
        // in the second variant MUCMA is switched off for the last third, as tg_seq does
        if (variant == 1 && mode == 1 && i == run * 2 / 3) {
          c.mucma_en = false;
          bench.apply(c);
        }
        bench.drive(stimulus_vector(stim, settle + flush + i, ns));
        if (i == run / 8) first_eighth = monitor.xs.size();
        if (i == run / 4) first_quarter = monitor.xs.size();
        if (i == run * 3 / 4) last_quarter = monitor.xs.size();
        auto& outs = bench.outputs();
        for (; seen < outs.size(); seen++) {
          if (seen > size_t(kLatency)) monitor.add(outs[seen]);
          if (i > run * 3 / 4) {
            for (int n = 0; n < nsym; n++) {
              double re = outs[seen].data[(nsym + n) * 2] / 512.0;
              double im = outs[seen].data[(nsym + n) * 2 + 1] / 512.0;
              err += (re * re + im * im - 2.0) * (re * re + im * im - 2.0);
              err_count++;
            }
          }
        }
        while (monitor.ready()) {
          auto corr = monitor.take(&rho);
          if (rho_start == 0) rho_start = rho;
          if (mode == 1) bench.set_corr(corr);
        }
      }
      rho_final[mode] = monitor.rho_from(last_quarter);
      rho_early[mode] = monitor.rho_from(first_eighth, first_quarter);
      y_error[mode] = err / std::max(1, err_count);
    }
    bench.apply(Commands{});
    report(variant == 0 ? "mucma_separates" : "mucma_then_cma",
           rho_start > 0.9 && rho_final[0] > 0.9 && rho_early[1] < 0.3 && rho_final[1] < 0.3 && y_error[1] < 0.3,
           format("correlation %.2f at start, %.2f without MUCMA, %.2f early and %.2f at the end with it, Y error %.3f",
                  rho_start, rho_final[0], rho_early[1], rho_final[1], y_error[1]));
  }

  // RDE on 16QAM after a CMA start, against the double-precision reference. The ring error only
  // takes over after the first lock, so the threshold lets the unit lock early in the CMA half.
  if (want("rde")) {
    auto qam = load<int16_t>("mimo_rde_in.bin");
    auto ref = load<double>("mimo_rde_ref.bin");
    const int rde_from = int(params["rde_from"]);
    const uint64_t rings_word = (uint64_t(58996) << 32) | (uint64_t(32776) << 16) | 6555u;
    bench.top()->cfg_mu_shift = params["rde_mu_shift"];
    bench.top()->cfg_step_min = 0;
    bench.top()->cfg_step_max = 0;
    bench.set_corr(std::vector<int>(14, 0));

    // Unlocked, RDE mode adapts with CMA against 21/16 of the middle ring: the run equals a CMA run
    // with that radius, outputs and taps alike
    const int acquire_run = 600;
    bench.top()->cfg_lock_thresh = 0;
    bench.top()->cfg_rde_r2 = rings_word;
    std::vector<std::vector<int>> acquire_out[2];
    std::vector<int64_t> acquire_acc[2];
    for (int mode = 0; mode < 2; mode++) {
      bench.top()->cfg_mode = mode;
      bench.top()->cfg_cma_r2 = mode ? 32768 : 32776 + (32776 >> 2) + (32776 >> 4);
      bench.reset();
      for (int i = 0; i < acquire_run; i++) bench.drive(stimulus_vector(qam, i, ns));
      bench.idle(4);
      for (size_t m = kLatency + 1; m < bench.outputs().size(); m++) acquire_out[mode].push_back(bench.outputs()[m].data);
      acquire_acc[mode] = bench.read_acc();
    }
    bool acquire_same = acquire_out[0] == acquire_out[1] && acquire_acc[0] == acquire_acc[1];
    report("rde_acquire", acquire_same && acquire_out[0].size() > 500,
           format("unlocked RDE run %s the CMA run at radius 43018 over %d blocks",
                  acquire_same ? "equals" : "differs from", int(acquire_out[0].size())));

    bench.top()->cfg_lock_thresh = 65535;
    bench.top()->cfg_cma_r2 = 43254;
    bench.top()->cfg_rde_r2 = rings_word;
    bench.top()->cfg_mode = 0;
    bench.reset();
    for (int i = 0; i < stim_vectors; i++) {
      bench.top()->cfg_mode = i >= rde_from;
      bench.drive(stimulus_vector(qam, i, ns));
    }
    bench.idle(4);
    bench.top()->cfg_mode = 0;
    bench.top()->cfg_cma_r2 = 32768;
    bench.top()->cfg_mu_shift = params["mu_shift"];
    bench.top()->cfg_lock_thresh = 1000;
    const double rings[3] = {2 * 229.0 * 229.0 / 262144.0, (229.0 * 229.0 + 687.0 * 687.0) / 262144.0,
                             2 * 687.0 * 687.0 / 262144.0};
    auto& outs = bench.outputs();
    double rtl = 0;
    double reference = 0;
    int count = 0;
    for (size_t m = kLatency + 1; m < outs.size(); m++) {
      int u = int(m) - kLatency;
      if (u < stim_vectors * 3 / 4 || u >= stim_vectors - kLatency - 2) continue;
      double sum = 0;
      for (int i = 0; i < 2 * nsym; i++) {
        double re = outs[m].data[2 * i] / 512.0;
        double im = outs[m].data[2 * i + 1] / 512.0;
        double power = re * re + im * im;
        double radius = power < (rings[0] + rings[1]) / 2 ? rings[0]
                        : power < (rings[1] + rings[2]) / 2 ? rings[1] : rings[2];
        sum += (radius - power) * (radius - power);
      }
      rtl += sum / (2 * nsym);
      reference += ref[u];
      count++;
    }
    rtl /= count;
    reference /= count;
    report("rde_final_error", rtl < 1.4 * reference && rtl > 0.7 * reference,
           format("rtl %.4f, reference %.4f over %d blocks", rtl, reference, count));
  }

  // Reset in mid-traffic: no output while in reset, spike taps and exact outputs afterwards, and a
  // vector in the first cycle after reset is taken
  if (want("reset")) {
    bench.reset();
    bench.apply(Commands{});
    for (int i = 0; i < 300; i++) bench.drive(stimulus_vector(stim, i, ns));
    bench.outputs().clear();
    bench.top()->rst_n = 0;
    for (int i = 300; i < 303; i++) bench.drive(stimulus_vector(stim, i, ns));
    bool quiet = bench.outputs().empty();
    bench.top()->rst_n = 1;
    bench.outputs().clear();
    std::vector<Vector> in;
    for (int i = 303; i < 340; i++) {
      in.push_back(stimulus_vector(stim, i, ns));
      bench.drive(in.back());
    }
    bench.idle(4);
    auto spike = taps_of(std::vector<int64_t>(kCoef, 0));
    spike[(0 * kTaps + 7) * 2] = 4044;
    spike[(3 * kTaps + 7) * 2] = 4044;
    auto& outs = bench.outputs();
    int mismatches = 0;
    int checked = 0;
    for (size_t m = kLatency + 1; m < outs.size(); m++) {
      int u = int(m) - kLatency;
      if (u + 1 >= int(in.size()) || u >= 24) break;
      checked++;
      if (fir_reference(in, u, spike, ns) != outs[m].data) mismatches++;
      if (outs[m].lock || !outs[m].suspect) mismatches++;
    }
    bool count_ok = outs.size() == in.size();
    report("reset_mid_traffic", quiet && count_ok && mismatches == 0 && checked > 10,
           format("quiet in reset %d, %zu outputs for %zu vectors, %d blocks checked, %d mismatches", int(quiet),
                  outs.size(), in.size(), checked, mismatches));
  }

  // Saturating accumulators clamp and pulse tap_saturated
  if (want("saturate")) {
    bench.reset();
    bench.apply(Commands{});
    std::vector<int64_t> acc(kCoef);
    for (int i = 0; i < kCoef; i++) acc[i] = (i % 2) ? -(1 << 23) + 3 : (1 << 23) - 3;
    bench.write_acc(acc);
    bench.top()->cfg_mu_shift = 0;
    for (int i = 0; i < 80; i++) bench.drive(stimulus_vector(stim, i, ns));
    bench.top()->cfg_mu_shift = params["mu_shift"];
    auto now = bench.read_acc();
    int at_limit = 0;
    for (auto a : now) at_limit += (a == (1 << 23) - 1 || a == -(1 << 23));
    report("tap_saturation", bench.saturations() > 0 && at_limit > 0,
           format("%d pulses, %d accumulators at a limit", bench.saturations(), at_limit));
  }

  return summary("tg_mimo");
}
