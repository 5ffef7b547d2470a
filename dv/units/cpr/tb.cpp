// tg_cpr unit testbench: bit-exact phase estimation, unwrap and derotation against the
// NumPy reference, symbol errors per polarization, lock, restart and bubble independence.
#include <verilated.h>

#include "unit_bench.h"

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtg_cpr.h"

namespace {

using namespace unit;

int g_ns = 8;
int g_nsym = 4;
int g_seed = 1;

struct Symbol {
  int re;
  int im;
};

struct Case {
  int vectors = 0;
  int start = 0;
  int window = 0;
  int restart = -1;
  int mode = 0;
  int thresh = 13491;
  // symbol errors of the double-precision search per polarization, -1 where none is given
  int reference[2] = {-1, -1};
  // [pol][vector][lane]
  std::vector<std::vector<std::vector<Symbol>>> in;
  std::vector<std::vector<std::vector<Symbol>>> expected;
  std::vector<std::vector<std::vector<int>>> bits;
};

bool load_case(const std::string& name, Case& c) {
  std::ifstream f("cpr_" + name + ".txt");
  std::ifstream cfg("cpr_" + name + ".cfg");
  if (!f || !cfg) {
    return false;
  }
  cfg >> c.restart >> c.mode >> c.thresh >> c.reference[0] >> c.reference[1];
  f >> c.vectors >> c.start >> c.window;
  c.in.assign(2, {});
  c.expected.assign(2, {});
  c.bits.assign(2, {});
  for (int n = 0; n < c.vectors; ++n) {
    for (int p = 0; p < 2; ++p) {
      std::vector<Symbol> in(g_nsym), exp(g_nsym);
      std::vector<int> bits(g_nsym);
      for (auto& s : in) f >> s.re >> s.im;
      for (auto& s : exp) f >> s.re >> s.im;
      for (auto& b : bits) f >> b;
      c.in[p].push_back(in);
      c.expected[p].push_back(exp);
      c.bits[p].push_back(bits);
    }
  }
  return bool(f);
}

template <typename W>
void pack(W& wide, const std::vector<Symbol>& lanes) {
  const int words = (g_nsym * 24 + 31) / 32;
  for (int w = 0; w < words; ++w) wide[w] = 0;
  for (int k = 0; k < g_nsym; ++k) {
    uint32_t field = (uint32_t(lanes[k].re) & 0xFFF) | ((uint32_t(lanes[k].im) & 0xFFF) << 12);
    for (int b = 0; b < 24; ++b) {
      if ((field >> b) & 1) {
        int bit = k * 24 + b;
        wide[bit / 32] |= 1u << (bit % 32);
      }
    }
  }
}

int sign12(uint32_t v) { return (v & 0x800) ? int(v) - 4096 : int(v); }

template <typename W>
std::vector<Symbol> unpack(const W& wide) {
  std::vector<Symbol> lanes(g_nsym);
  for (int k = 0; k < g_nsym; ++k) {
    uint32_t field = 0;
    for (int b = 0; b < 24; ++b) {
      int bit = k * 24 + b;
      field |= ((wide[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    lanes[k] = {sign12(field & 0xFFF), sign12(field >> 12)};
  }
  return lanes;
}

struct Output {
  std::vector<Symbol> x;
  std::vector<Symbol> y;
  bool suspect;
  bool lock;
};

class Bench {
 public:
  Bench() : ctx_(new VerilatedContext), top_(nullptr) {
    ctx_->randReset(2);
    ctx_->randSeed(g_seed++);
    top_.reset(new Vtg_cpr{ctx_.get()});
  }
  ~Bench() { top_->final(); }

  void tick() {
    top_->clk = 0;
    ctx_->timeInc(1);
    top_->eval();
    top_->clk = 1;
    ctx_->timeInc(1);
    top_->eval();
    if (top_->out_valid) {
      outputs.push_back({unpack(top_->out_x_data), unpack(top_->out_y_data),
                         bool(top_->out_suspect), bool(top_->cpr_lock)});
    }
  }

  void idle() {
    top_->in_valid = 0;
    tick();
  }

  void reset(int window, int thresh, int mode = 0) {
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->in_suspect = 0;
    top_->cfg_mode = mode;
    top_->cfg_cpr_window = window;
    top_->cfg_lock_thresh = thresh;
    top_->seq_restart = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
    outputs.clear();
  }

  void push(const std::vector<Symbol>& x, const std::vector<Symbol>& y, bool suspect) {
    pack(top_->in_x_data, x);
    pack(top_->in_y_data, y);
    top_->in_suspect = suspect;
    top_->in_valid = 1;
    tick();
    top_->in_valid = 0;
  }

  void restart() {
    top_->seq_restart = 1;
    tick();
    tick();
    top_->seq_restart = 0;
  }

  std::vector<Output> outputs;

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtg_cpr> top_;
};

int latency() {
  int look = (15 + g_nsym - 1) / g_nsym;
  int levels = 0;
  while ((1 << levels) < g_nsym) ++levels;
  return 24 + look + levels + (levels + 1) / 2;
}

// Runs one case and returns the outputs, indexed by input vector
// Vectors from fill_from to fill_from + fill - 1 are replaced by full-scale noise, as the
// leftovers that tg_mimo and tg_foe can hand over after a reset or restart.
std::vector<Output> run_case(const Case& c, double bubble_rate,
                             uint32_t seed, int flush, int fill_from = -1, int fill = 0) {
  Bench bench;
  bench.reset(c.window, c.thresh, c.mode);
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  std::uniform_int_distribution<int> junk(-2048, 2047);
  for (int n = 0; n < c.vectors + flush; ++n) {
    if (n == c.restart) bench.restart();
    while (uni(rng) < bubble_rate) bench.idle();
    int src = n < c.vectors ? n : c.vectors - 1;
    if (n >= fill_from && n < fill_from + fill) {
      std::vector<Symbol> x(g_nsym), y(g_nsym);
      for (auto* v : {&x, &y}) {
        for (auto& s : *v) s = {junk(rng), junk(rng)};
      }
      bench.push(x, y, false);
    } else {
      bench.push(c.in[0][src], c.in[1][src], false);
    }
  }
  bench.idle();
  std::vector<Output> by_input;
  int d = latency();
  for (size_t m = d; m < bench.outputs.size(); ++m) by_input.push_back(bench.outputs[m]);
  return by_input;
}

int compare_exact(const Case& c, const std::vector<Output>& out, int& checked) {
  int mismatches = 0;
  checked = 0;
  int d = latency();
  (void)d;
  int look = (15 + g_nsym - 1) / g_nsym;
  for (int n = c.start; n < c.vectors - look && n < int(out.size()); ++n) {
    for (int p = 0; p < 2; ++p) {
      const auto& got = p == 0 ? out[n].x : out[n].y;
      for (int k = 0; k < g_nsym; ++k) {
        ++checked;
        if (got[k].re != c.expected[p][n][k].re || got[k].im != c.expected[p][n][k].im) {
          if (mismatches < 5) {
            std::printf("  mismatch vector %d pol %d lane %d: got %d,%d expected %d,%d\n", n, p,
                        k, got[k].re, got[k].im, c.expected[p][n][k].re,
                        c.expected[p][n][k].im);
          }
          ++mismatches;
        }
      }
    }
  }
  return mismatches;
}

// Symbol errors after the best constant quarter-turn per polarization
int symbol_errors(const Case& c, const std::vector<Output>& out, int pol, int from, int& total) {
  int best = -1;
  total = 0;
  for (int q = 0; q < 4; ++q) {
    int errors = 0;
    int count = 0;
    for (int n = from; n < c.vectors && n < int(out.size()); ++n) {
      const auto& got = pol == 0 ? out[n].x : out[n].y;
      for (int k = 0; k < g_nsym; ++k) {
        int re = got[k].re, im = got[k].im;
        for (int r = 0; r < q; ++r) {
          int t = re;
          re = -im;
          im = t;
        }
        int bits = (re < 0 ? 1 : 0) | (im < 0 ? 2 : 0);
        if (c.mode == 1) {
          auto level = [](int v) { return v >= 458 ? 3 : v >= 0 ? 2 : v >= -458 ? 1 : 0; };
          bits = 4 + level(re) + 4 * level(im);
        }
        errors += bits != c.bits[pol][n][k];
        ++count;
      }
    }
    if (best < 0 || errors < best) best = errors;
    total = count;
  }
  return best;
}

void test_case(const std::string& name, double bubbles) {
  Case c;
  if (!load_case(name, c)) {
    report(name, false, "missing stimulus");
    return;
  }
  auto out = run_case(c, bubbles, 7, latency() + 2);
  int checked = 0;
  int mismatches = compare_exact(c, out, checked);
  std::string label = bubbles > 0 ? name + "/bubbles" : name;
  report(label + " exact", mismatches == 0 && checked > 0,
         std::to_string(checked) + " symbols, " + std::to_string(mismatches) + " mismatches");

  int settle = c.start + 48;
  for (int p = 0; p < 2; ++p) {
    int total = 0;
    int errors = symbol_errors(c, out, p, settle, total);
    if (c.reference[p] < 0) {
      report(label + (p == 0 ? " ser x" : " ser y"), errors * 1000 <= total,
             std::to_string(errors) + " errors in " + std::to_string(total));
    } else {
      // Within 10% and 5 symbols of the double-precision search on the same stream
      int allowed = c.reference[p] + c.reference[p] / 10 + 5;
      report(label + (p == 0 ? " ser x" : " ser y"), errors <= allowed,
             std::to_string(errors) + " errors in " + std::to_string(total) + ", double precision " +
                 std::to_string(c.reference[p]) + ", allowed " + std::to_string(allowed));
    }
  }

  int unlocked = 0;
  int flagged = 0;
  int checked_lock = 0;
  for (int n = settle; n < c.vectors && n < int(out.size()); ++n) {
    ++checked_lock;
    unlocked += !out[n].lock;
    flagged += out[n].suspect;
  }
  report(label + " lock", unlocked == 0 && flagged == 0 && checked_lock > 0,
         std::to_string(unlocked) + " unlocked and " + std::to_string(flagged) +
             " suspect vectors of " + std::to_string(checked_lock));

  bool early_flagged = true;
  int first = c.restart < 0 ? 0 : std::max(0, c.restart - latency());
  for (int n = first; n < c.start && n < int(out.size()); ++n) early_flagged &= out[n].suspect;
  report(label + " warmup suspect", early_flagged, "vectors before the unwrap start are flagged");
}

void test_bubbles() {
  Case c;
  if (!load_case("ref", c)) {
    report("bubbles", false, "missing stimulus");
    return;
  }
  auto plain = run_case(c, 0.0, 3, latency() + 2);
  auto holey = run_case(c, 0.3, 11, latency() + 2);
  int diffs = 0;
  size_t count = std::min(plain.size(), holey.size());
  for (size_t n = c.start; n < count; ++n) {
    for (int k = 0; k < g_nsym; ++k) {
      diffs += plain[n].x[k].re != holey[n].x[k].re || plain[n].x[k].im != holey[n].x[k].im;
      diffs += plain[n].y[k].re != holey[n].y[k].re || plain[n].y[k].im != holey[n].y[k].im;
    }
    diffs += plain[n].suspect != holey[n].suspect;
  }
  report("bubbles identical", diffs == 0 && count > size_t(c.start),
         std::to_string(count) + " vectors, " + std::to_string(diffs) + " differences");
  test_case("ref", 0.3);
}

void test_fill(const std::string& name) {
  Case c;
  if (!load_case(name, c)) {
    report(name + "/fill", false, "missing stimulus");
    return;
  }
  const int fill = 16;
  int from = c.restart < 0 ? 0 : c.restart;
  auto plain = run_case(c, 0.0, 7, latency() + 2);
  auto filled = run_case(c, 0.0, 7, latency() + 2, from, fill);
  int checked = 0;
  int mismatches = compare_exact(c, filled, checked);
  report(name + "/fill exact", mismatches == 0 && checked > 0,
         std::to_string(checked) + " symbols, " + std::to_string(mismatches) + " mismatches after " +
             std::to_string(fill) + " noise vectors from vector " + std::to_string(from));

  int diffs = 0;
  size_t count = std::min(plain.size(), filled.size());
  for (size_t n = c.start; n < count; ++n) {
    diffs += plain[n].suspect != filled[n].suspect || plain[n].lock != filled[n].lock;
  }
  report(name + "/fill flags", diffs == 0 && count > size_t(c.start),
         std::to_string(count - c.start) + " vectors, " + std::to_string(diffs) + " differences");
}

void test_lock_runs() {
  // With W = 0 a vector is good exactly when its lane-0 symbols are nonzero, so the run lengths
  // below are exact. Runs of 7 good never lock, 8 good lock, and 8 bad release.
  Bench bench;
  bench.reset(0, 13491, 0);
  std::vector<Symbol> zero(g_nsym, Symbol{0, 0});
  std::vector<Symbol> point(g_nsym, Symbol{512, 512});
  std::vector<int> pattern(48, 0);
  auto add = [&](int value, int count) { pattern.insert(pattern.end(), count, value); };
  for (int i = 0; i < 3; ++i) {
    add(1, 7);
    add(0, 1);
  }
  add(1, 8);
  add(0, 8);
  add(1, 8);
  for (int i = 0; i < 2; ++i) {
    add(0, 7);
    add(1, 1);
  }
  add(0, 8);
  add(0, 48);
  for (int good : pattern) bench.push(good ? point : zero, good ? point : zero, false);

  std::vector<int> spans;
  int run = 0;
  for (const auto& o : bench.outputs) {
    if (o.lock) {
      ++run;
    } else if (run > 0) {
      spans.push_back(run);
      run = 0;
    }
  }
  std::string detail = "lock spans";
  for (int span : spans) detail += " " + std::to_string(span);
  report("lock run lengths", run == 0 && spans == std::vector<int>{8, 24}, detail + ", expected 8 24");
}

// Eight Y symbols of the qam17 stream turned by 45 degrees at input vector 600, as an excursion of
// the phase ahead of the unit that moves no pilot out of its quadrant. The lock must hold, and
// every output vector that holds a turned symbol must be flagged.
void test_excursion() {
  Case c;
  if (!load_case("qam17", c)) {
    report("excursion", false, "missing stimulus");
    return;
  }
  const int first = 600;
  const int turned = 8;
  const int last = first + (turned - 1) / g_nsym;
  for (int j = 0; j < turned; ++j) {
    Symbol& s = c.in[1][first + j / g_nsym][j % g_nsym];
    // exp(j pi/4) with 1/sqrt(2) as 181/256
    int re = (181 * (s.re - s.im) + 128) >> 8;
    int im = (181 * (s.re + s.im) + 128) >> 8;
    s = {re, im};
  }
  auto out = run_case(c, 0.0, 7, latency() + 2);
  int unlocked = 0;
  int flagged = 0;
  int missed = 0;
  for (int n = c.start + 48; n < c.vectors && n < int(out.size()); ++n) {
    unlocked += !out[n].lock;
    flagged += out[n].suspect;
    if (n >= first && n <= last) missed += !out[n].suspect;
  }
  report("excursion flagged", unlocked == 0 && missed == 0,
         std::to_string(missed) + " of " + std::to_string(last - first + 1) +
             " turned vectors unflagged, " + std::to_string(unlocked) + " unlocked, " +
             std::to_string(flagged) + " flagged in all");
}

void test_noise_unlocked(int mode) {
  // Gaussian noise carries no phase, so lock must stay low and every vector flagged
  Bench bench;
  bench.reset(15, mode == 1 ? 8192 : 13491, mode);
  std::mt19937 rng(5);
  std::normal_distribution<double> gauss(0.0, 512.0);
  for (int n = 0; n < 400; ++n) {
    std::vector<Symbol> x(g_nsym), y(g_nsym);
    for (auto* v : {&x, &y}) {
      for (auto& s : *v) s = {int(std::lround(gauss(rng))), int(std::lround(gauss(rng)))};
    }
    bench.push(x, y, false);
  }
  int locked = 0;
  int unflagged = 0;
  for (const auto& o : bench.outputs) {
    locked += o.lock;
    unflagged += !o.suspect;
  }
  report(mode == 1 ? "noise stays unlocked qam" : "noise stays unlocked", locked == 0 && unflagged == 0,
         std::to_string(locked) + " locked, " + std::to_string(unflagged) + " unflagged");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* arg = Verilated::commandArgsPlusMatch("ns=");
  if (arg && *arg) g_ns = std::atoi(arg + 4);
  g_nsym = g_ns / 2;
  std::string test = "all";
  arg = Verilated::commandArgsPlusMatch("test=");
  if (arg && *arg) test = arg + 6;
  arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) g_seed = std::atoi(arg + 6);

  if (test == "all" || test == "ref") test_case("ref", 0.0);
  if (test == "all" || test == "wide") test_case("wide", 0.0);
  if (test == "all" || test == "narrow") test_case("narrow", 0.0);
  if (test == "all" || test == "restart") test_case("restart", 0.0);
  if (test == "all" || test == "qam") test_case("qam", 0.0);
  if (test == "all" || test == "qam17") test_case("qam17", 0.0);
  if (test == "all" || test == "bubbles") test_bubbles();
  if (test == "all" || test == "fill") {
    test_fill("ref");
    test_fill("restart");
    test_fill("qam17");
  }
  if (test == "all" || test == "noise") {
    test_noise_unlocked(0);
    test_noise_unlocked(1);
  }
  if (test == "all" || test == "lock") test_lock_runs();
  if (test == "all" || test == "excursion") test_excursion();

  return unit::summary("tg_cpr");
}
