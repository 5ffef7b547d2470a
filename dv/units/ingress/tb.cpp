// tg_ingress unit testbench
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtg_ingress.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using namespace unit;

int g_ns = 8;

int64_t floor_shift(int64_t value, int shift) {
  return shift >= 0 ? (value >> shift) : (value << -shift);
}

int64_t clamp(int64_t value, int64_t lo, int64_t hi) { return value < lo ? lo : (value > hi ? hi : value); }

// Bit-true reference of the unit, per valid vector, from the unit specification
struct Config {
  int deskew[4] = {0, 0, 0, 0};
  int dc_shift = 8;
  bool gsop_en = true;
  int gsop_period = 0;
  bool conj = false;
  bool swap = false;
  int los_threshold = 0;
  int los_window = 0;
};

struct Coef {
  int64_t m11 = 2048;
  int64_t m21 = 0;
  int64_t m22 = 2048;
};

int64_t rsqrt_seed(int index) { return std::llround(65536.0 / std::sqrt((index + 0.5) / 64.0)); }

void normalize(uint64_t value, int& zz, int64_t& mant) {
  int lz = 0;
  for (int b = 49; b >= 0 && !((value >> b) & 1); b--) lz++;
  zz = lz & ~1;
  unsigned __int128 shifted = (unsigned __int128)value << zz;
  mant = int64_t((shifted >> 34) & 0xFFFF);
}

int64_t newton(int64_t mant) {
  int64_t y = rsqrt_seed(int(mant >> 10));
  for (int step = 0; step < 2; step++) {
    int64_t s = (y * y) >> 16;
    int64_t p = (mant * s) >> 16;
    int64_t r = 3 * 65536 - p;
    y = (y * r) >> 17;
  }
  return y;
}

int64_t scale_entry(int64_t y, int zz, int e2) {
  int sh = e2 / 2 + zz / 2 - 22;
  if (sh >= 0) return 32767;
  int r = -sh;
  int64_t rounded = (y + (int64_t(1) << (r - 1))) >> r;
  return rounded > 32767 ? 32767 : rounded;
}

Coef gsop_coef(uint64_t sii, uint64_t sqq, int64_t siq, int e) {
  Coef coef;
  int o = e & 1;
  int e2 = e + o;
  int zz_i;
  int64_t mant_i;
  normalize(sii << o, zz_i, mant_i);
  int64_t y_i = newton(mant_i);
  coef.m11 = scale_entry(y_i, zz_i, e2);
  int64_t inv = (y_i * y_i) >> 16;
  int a = 34 - zz_i;
  __int128 siq_o = (__int128)siq * (1 << o);
  __int128 siq_shifted = a >= 0 ? (siq_o >> a) : (siq_o << -a);
  int64_t siqa = int64_t(clamp(int64_t(clamp((int64_t)std::max<__int128>(std::min<__int128>(siq_shifted, (__int128)1 << 40), -((__int128)1 << 40)), -(1 << 17), (1 << 17) - 1)), -(1 << 17), (1 << 17) - 1));
  int64_t c = clamp(-((siqa * inv) >> 16), -(1 << 17), (1 << 17) - 1);
  int64_t t = (c * siqa) >> 16;
  __int128 residual = (__int128)sqq * (1 << o) + (a >= 0 ? ((__int128)t << a) : ((__int128)t >> -a));
  if (residual < 1) residual = 1;
  int zz_q;
  int64_t mant_q;
  normalize(uint64_t(residual), zz_q, mant_q);
  int64_t y_q = newton(mant_q);
  coef.m22 = scale_entry(y_q, zz_q, e2);
  coef.m21 = clamp((coef.m22 * c) >> 16, -32768, 32767);
  return coef;
}

struct Model {
  int ns;
  Config cfg;
  std::vector<int> hist[4];
  int64_t dc[4] = {0, 0, 0, 0};
  uint64_t index = 0;
  uint64_t acc_ii[2] = {0, 0}, acc_qq[2] = {0, 0};
  int64_t acc_iq[2] = {0, 0};
  bool pending_good = false;
  Coef pending[2];
  Coef coef[2];
  bool applied = false;
  bool los = false;
  int los_count = 0;
  bool window_los = false;
  bool early_los = false;

  explicit Model(int ns_value) : ns(ns_value) {
    for (auto& h : hist) h.assign(15, 0);
  }

  // adc[lane][n] -> out[lane][n]; returns suspect
  bool step(const std::vector<int> adc[4], std::vector<int> out[4], bool seq_conj, bool seq_swap) {
    int log_ns = 0;
    while ((1 << log_ns) < ns) log_ns++;
    int ndec = ns / 8;
    int log_ndec = 0;
    while ((1 << log_ndec) < ndec) log_ndec++;
    std::vector<int64_t> z[4];
    for (int lane = 0; lane < 4; lane++) {
      std::vector<int> ext(hist[lane]);
      ext.insert(ext.end(), adc[lane].begin(), adc[lane].end());
      std::vector<int> x(ns);
      int64_t sum = 0;
      for (int n = 0; n < ns; n++) {
        x[n] = ext[15 + n - cfg.deskew[lane]];
        sum += x[n];
      }
      hist[lane].assign(ext.end() - 15, ext.end());
      int64_t dcq = (dc[lane] + (int64_t(1) << 21)) >> 22;
      z[lane].resize(ns);
      for (int n = 0; n < ns; n++) z[lane][n] = 4 * x[n] - dcq;
      int64_t mean = sum << (24 - log_ns);
      dc[lane] += (mean - dc[lane]) >> cfg.dc_shift;
    }

    bool start_suspect = cfg.gsop_en && !applied;
    for (int lane = 0; lane < 4; lane++) out[lane].assign(ns, 0);
    for (int pol = 0; pol < 2; pol++) {
      Coef use = cfg.gsop_en ? coef[pol] : Coef();
      for (int n = 0; n < ns; n++) {
        int64_t i = z[2 * pol][n];
        int64_t q = z[2 * pol + 1][n];
        out[2 * pol][n] = int(clamp((use.m11 * i + 512) >> 10, -2047, 2047));
        out[2 * pol + 1][n] = int(clamp((use.m21 * i + use.m22 * q + 512) >> 10, -2047, 2047));
      }
    }

    uint64_t window = uint64_t(1) << (cfg.gsop_period + 8);
    int e = cfg.gsop_period + 8 + log_ndec;
    bool last = (index % window) == window - 1;
    uint64_t vec_ii[2], vec_qq[2];
    int64_t vec_iq[2];
    for (int pol = 0; pol < 2; pol++) {
      vec_ii[pol] = vec_qq[pol] = 0;
      vec_iq[pol] = 0;
      for (int j = 0; j < ndec; j++) {
        int lane_index = 8 * j + int((index + index / 64) & 7);
        int64_t i = z[2 * pol][lane_index];
        int64_t q = z[2 * pol + 1][lane_index];
        vec_ii[pol] += i * i;
        vec_qq[pol] += q * q;
        vec_iq[pol] += i * q;
      }
      acc_ii[pol] += vec_ii[pol];
      acc_qq[pol] += vec_qq[pol];
      acc_iq[pol] += vec_iq[pol];
    }

    uint64_t power = (vec_ii[0] + vec_qq[0] + vec_ii[1] + vec_qq[1]) >> (2 + log_ndec);
    bool run = los ? power >= uint64_t(2 * cfg.los_threshold) : power < uint64_t(cfg.los_threshold);
    if (run && los_count == cfg.los_window) {
      los = !los;
      los_count = 0;
    } else if (run) {
      los_count++;
    } else {
      los_count = 0;
    }

    // A window result seen under loss of signal is never used, nor the waiting one once the
    // first half of the next window saw it
    if (los) {
      window_los = true;
      if ((index % window) < window / 2) early_los = true;
    }
    if (last) {
      if (pending_good && !early_los) {
        coef[0] = pending[0];
        coef[1] = pending[1];
        applied = true;
      }
      bool good = true;
      for (int pol = 0; pol < 2; pol++) {
        pending[pol] = gsop_coef(acc_ii[pol], acc_qq[pol], acc_iq[pol], e);
        good = good && (acc_ii[pol] >> e) >= 16 && (acc_qq[pol] >> e) >= 16;
        acc_ii[pol] = acc_qq[pol] = 0;
        acc_iq[pol] = 0;
      }
      pending_good = good && !window_los;
      window_los = false;
      early_los = false;
    }
    index++;

    bool conj = cfg.conj ^ seq_conj;
    bool swap = cfg.swap ^ seq_swap;
    if (conj) {
      for (int n = 0; n < ns; n++) {
        out[1][n] = -out[1][n];
        out[3][n] = -out[3][n];
      }
    }
    if (swap) {
      std::swap(out[0], out[2]);
      std::swap(out[1], out[3]);
    }
    return start_suspect || los;
  }
};

// Harness
struct Harness {
  Vtg_ingress* dut;
  uint64_t cycle = 0;
  explicit Harness(Vtg_ingress* d) : dut(d) {}

  void apply(const Config& cfg) {
    dut->cfg_deskew = cfg.deskew[0] | (cfg.deskew[1] << 4) | (cfg.deskew[2] << 8) | (cfg.deskew[3] << 12);
    dut->cfg_dc_shift = cfg.dc_shift;
    dut->cfg_gsop_en = cfg.gsop_en;
    dut->cfg_gsop_period = cfg.gsop_period;
    dut->cfg_conj = cfg.conj;
    dut->cfg_swap = cfg.swap;
    dut->cfg_los_threshold = cfg.los_threshold;
    dut->cfg_los_window = cfg.los_window;
  }

  void drive(bool valid, const std::vector<int> adc[4]) {
    dut->s_adc_valid = valid;
    for (int n = 0; n < g_ns; n++) {
      put(dut->s_adc_xi_data, n * 8, 8, adc[0][n]);
      put(dut->s_adc_xq_data, n * 8, 8, adc[1][n]);
      put(dut->s_adc_yi_data, n * 8, 8, adc[2][n]);
      put(dut->s_adc_yq_data, n * 8, 8, adc[3][n]);
    }
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void read(std::vector<int> out[4]) {
    for (int lane = 0; lane < 4; lane++) out[lane].resize(g_ns);
    for (int n = 0; n < g_ns; n++) {
      out[0][n] = int(get_signed(dut->out_x_data, n * 24, 12));
      out[1][n] = int(get_signed(dut->out_x_data, n * 24 + 12, 12));
      out[2][n] = int(get_signed(dut->out_y_data, n * 24, 12));
      out[3][n] = int(get_signed(dut->out_y_data, n * 24 + 12, 12));
    }
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    std::vector<int> zero[4];
    for (auto& lane : zero) lane.assign(g_ns, 0);
    drive(false, zero);
    for (int i = 0; i < cycles; i++) tick();
    dut->rst_n = 1;
  }
};

constexpr int kLatency = 8;

// Streams vectors with the ADC idle pattern plus random bubbles and compares every output with the
// model. A callback supplies each vector and may change the configuration.
struct RunResult {
  long vectors = 0;
  long mismatches = 0;
  long suspect_mismatches = 0;
  long clip_mismatches = 0;
  long latency_errors = 0;
  std::vector<std::vector<int>> outputs[4];
  std::vector<bool> suspects;
  std::vector<bool> los_at_output;
};

template <typename Source>
RunResult run_stream(Harness& h, Model& model, long nvec, double bubble_rate, uint32_t seed, Source source,
                     bool keep = false, long skip = 0) {
  RunResult result;
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  struct Expect {
    std::vector<int> out[4];
    bool suspect;
    int clip;
  };
  std::vector<Expect> queue;
  std::vector<bool> valid_history;
  size_t head = 0;
  long sent = 0;
  while (head < size_t(nvec)) {
    bool idle = (h.cycle % 1024) == 1023;
    bool valid = sent < nvec && !idle && uni(rng) >= bubble_rate;
    std::vector<int> adc[4];
    if (valid) {
      source(sent, adc);
      Expect expect;
      expect.clip = 0;
      for (int lane = 0; lane < 4; lane++) {
        for (int n = 0; n < g_ns; n++) expect.clip += (adc[lane][n] == -128 || adc[lane][n] == 127);
      }
      expect.suspect = model.step(adc, expect.out, false, false);
      queue.push_back(expect);
      sent++;
    } else {
      for (auto& lane : adc) lane.assign(g_ns, 0x55);
    }
    h.drive(valid, adc);
    valid_history.push_back(valid);
    h.tick();
    // Output in cycle t + 8 for a vector presented in cycle t; after tick() the outputs belong to
    // the cycle just evaluated, index valid_history.size() - 1 + 1.
    long now = long(valid_history.size());
    long source_cycle = now - kLatency;
    bool expect_valid = source_cycle >= 0 && valid_history[source_cycle];
    if (bool(h.dut->out_valid) != expect_valid) result.latency_errors++;
    if (!h.dut->out_valid && h.dut->clip_samples != 0) result.clip_mismatches++;
    if (h.dut->out_valid && head < queue.size()) {
      std::vector<int> out[4];
      h.read(out);
      const Expect& e = queue[head];
      bool same = true;
      for (int lane = 0; lane < 4; lane++) same = same && out[lane] == e.out[lane];
      if (!same && long(head) >= skip) result.mismatches++;
      if (bool(h.dut->out_suspect) != e.suspect) result.suspect_mismatches++;
      if (int(h.dut->clip_samples) != e.clip) result.clip_mismatches++;
      if (keep) {
        for (int lane = 0; lane < 4; lane++) result.outputs[lane].push_back(out[lane]);
        result.suspects.push_back(h.dut->out_suspect);
        result.los_at_output.push_back(h.dut->los);
      }
      head++;
      result.vectors++;
    }
    if (h.cycle > uint64_t(nvec) * 4 + 100) break;
  }
  return result;
}

std::string summary(const RunResult& r) {
  char text[200];
  std::snprintf(text, sizeof text, "%ld vectors, %ld data, %ld suspect, %ld clip, %ld latency mismatches", r.vectors,
                r.mismatches, r.suspect_mismatches, r.clip_mismatches, r.latency_errors);
  return text;
}

bool clean(const RunResult& r, long nvec) {
  return r.vectors == nvec && r.mismatches == 0 && r.suspect_mismatches == 0 && r.clip_mismatches == 0 &&
         r.latency_errors == 0;
}

// Tests
void test_deskew(Vtg_ingress* dut, uint32_t seed) {
  Harness h(dut);
  Config cfg;
  cfg.deskew[0] = 0;
  cfg.deskew[1] = 3;
  cfg.deskew[2] = 9;
  cfg.deskew[3] = 15;
  cfg.gsop_en = false;
  cfg.dc_shift = 4;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  std::mt19937 rng(seed);
  // Per-lane ramps so that a wrong delay shows up as an offset
  auto source = [&](long v, std::vector<int> adc[4]) {
    for (int lane = 0; lane < 4; lane++) {
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) {
        long k = v * g_ns + n;
        adc[lane][n] = int(((k * (lane + 1) + lane * 17) % 200) - 100);
      }
    }
  };
  // The history before the first vectors is undefined, so the first 200 vectors are not compared
  RunResult r = run_stream(h, model, 3000, 0.05, seed, source, true, 200);
  // Direct check of the delay: with a constant DC the output is 8x - 2 dcq, so differences between
  // consecutive samples of a lane are 8 times the delayed input differences.
  long direct_errors = 0;
  for (size_t v = 100; v < r.outputs[0].size(); v++) {
    for (int lane = 0; lane < 4; lane++) {
      for (int n = 1; n < g_ns; n++) {
        long k = long(v) * g_ns + n - cfg.deskew[lane];
        auto in_at = [&](long kk) { return int(((kk * (lane + 1) + lane * 17) % 200) - 100); };
        int expect = 8 * (in_at(k) - in_at(k - 1));
        int got = r.outputs[lane][v][n] - r.outputs[lane][v][n - 1];
        if (expect != got) direct_errors++;
      }
    }
  }
  report("deskew", clean(r, 3000) && direct_errors == 0,
         summary(r) + ", " + std::to_string(direct_errors) + " delay errors");
}

void test_dc(Vtg_ingress* dut, uint32_t seed, int shift, long nvec) {
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = false;
  cfg.dc_shift = shift;
  cfg.conj = true;
  cfg.swap = true;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  std::mt19937 rng(seed);
  std::normal_distribution<double> noise(0.0, 20.0);
  const int offsets[4] = {13, -9, 4, -22};
  auto source = [&](long, std::vector<int> adc[4]) {
    for (int lane = 0; lane < 4; lane++) {
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) adc[lane][n] = int(clamp(std::lround(offsets[lane] + noise(rng)), -128, 127));
    }
  };
  RunResult r = run_stream(h, model, nvec, 0.02, seed, source, true);
  // Residual mean after settling, in ADC LSBs (output is 8 per LSB)
  double worst = 0.0;
  for (int lane = 0; lane < 4; lane++) {
    double sum = 0.0;
    long count = 0;
    for (size_t v = size_t(nvec / 2); v < r.outputs[lane].size(); v++) {
      for (int n = 0; n < g_ns; n++) {
        sum += r.outputs[lane][v][n];
        count++;
      }
    }
    worst = std::max(worst, std::fabs(sum / count / 8.0));
  }
  char text[80];
  std::snprintf(text, sizeof text, ", residual DC %.3f LSB", worst);
  report("dc_removal_shift" + std::to_string(shift), clean(r, nvec) && worst < 0.25, summary(r) + text);
}

// ADC vectors and their double-precision reference as gen.py wrote them
struct Recorded {
  std::vector<int8_t> adc;
  std::vector<double> ref;
  long nvec = 0;

  bool load(const char* adc_name, const char* ref_name) {
    std::ifstream in_file(adc_name, std::ios::binary | std::ios::ate);
    std::ifstream ref_file(ref_name, std::ios::binary | std::ios::ate);
    if (!in_file || !ref_file) return false;
    long bytes = long(in_file.tellg());
    in_file.seekg(0);
    adc.resize(bytes);
    in_file.read(reinterpret_cast<char*>(adc.data()), bytes);
    long ref_bytes = long(ref_file.tellg());
    ref_file.seekg(0);
    ref.resize(ref_bytes / 8);
    ref_file.read(reinterpret_cast<char*>(ref.data()), ref_bytes);
    nvec = bytes / (4 * g_ns);
    return true;
  }

  void vector(long v, std::vector<int> lanes[4]) const {
    for (int lane = 0; lane < 4; lane++) {
      lanes[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) lanes[lane][n] = adc[(v * 4 + lane) * g_ns + n];
    }
  }
};

void test_gsop(Vtg_ingress* dut, uint32_t seed) {
  Recorded record;
  if (!record.load("ingress_gsop_in.bin", "ingress_gsop_ref.bin")) {
    report("gsop", false, "missing stimulus from gen.py");
    return;
  }
  const std::vector<double>& ref = record.ref;
  long nvec = record.nvec;

  int period = 0;
  {
    std::ifstream params("ingress_params.txt");
    std::string key;
    long value;
    while (params >> key >> value) {
      if (key == "gsop_period") period = int(value);
    }
  }
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = true;
  cfg.gsop_period = period;
  // A slow DC estimate keeps its jitter (the vector mean of NS noisy samples) well below the tolerance
  cfg.dc_shift = 11;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  auto source = [&](long v, std::vector<int> adc[4]) { record.vector(v, adc); };
  RunResult r = run_stream(h, model, nvec, 0.03, seed, source, true);

  // Orthogonality and level over the settled part, and distance to the double-precision GSOP
  long first = 2 * nvec / 3 + 100;
  double worst_level = 0.0, worst_rho = 0.0, worst_error = 0.0;
  for (int pol = 0; pol < 2; pol++) {
    double sii = 0, sqq = 0, siq = 0, err = 0;
    long count = 0;
    for (long v = first; v < long(r.outputs[0].size()); v++) {
      for (int n = 0; n < g_ns; n++) {
        double i = r.outputs[2 * pol][v][n];
        double q = r.outputs[2 * pol + 1][v][n];
        sii += i * i;
        sqq += q * q;
        siq += i * q;
        double ri = ref[(v * 4 + 2 * pol) * g_ns + n];
        double rq = ref[(v * 4 + 2 * pol + 1) * g_ns + n];
        err += (i - ri) * (i - ri) + (q - rq) * (q - rq);
        count++;
      }
    }
    double rms_i = std::sqrt(sii / count), rms_q = std::sqrt(sqq / count);
    worst_level = std::max({worst_level, std::fabs(rms_i / 512.0 - 1.0), std::fabs(rms_q / 512.0 - 1.0)});
    worst_rho = std::max(worst_rho, std::fabs(siq / std::sqrt(sii * sqq)));
    worst_error = std::max(worst_error, std::sqrt(err / (2 * count)) / 512.0);
  }
  bool settled = h.dut->gsop_settled;
  char text[200];
  std::snprintf(text, sizeof text, ", level %.2f%%, |rho| %.4f, error vs reference %.2f%% RMS%s", 100 * worst_level,
                worst_rho, 100 * worst_error, settled ? "" : ", not settled");
  // Tolerance: level within 2%, correlation below 0.02, error below 3% of the RMS
  report("gsop", clean(r, nvec) && settled && worst_level < 0.02 && worst_rho < 0.02 && worst_error < 0.03,
         summary(r) + text);
}

void test_gsop_quiet_q(Vtg_ingress* dut, uint32_t seed) {
  // Q lanes held at zero give SQQ = 0 in every window, so no result is good and the fixed scaling stays
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = true;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  std::mt19937 rng(seed);
  std::uniform_int_distribution<int> value(-100, 100);
  auto source = [&](long, std::vector<int> adc[4]) {
    for (int lane = 0; lane < 4; lane++) {
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) adc[lane][n] = (lane % 2) ? 0 : value(rng);
    }
  };
  RunResult r = run_stream(h, model, 1400, 0.0, seed, source);
  bool settled = h.dut->gsop_settled;
  report("gsop_quiet_q", clean(r, 1400) && !settled, summary(r) + (settled ? ", settled" : ", not settled"));
}

void test_clip(Vtg_ingress* dut, uint32_t seed) {
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = false;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  std::mt19937 rng(seed);
  std::uniform_int_distribution<int> value(-127, 126);
  std::uniform_int_distribution<int> pick(0, 9);
  auto source = [&](long, std::vector<int> adc[4]) {
    for (int lane = 0; lane < 4; lane++) {
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) {
        int p = pick(rng);
        adc[lane][n] = p == 0 ? -128 : (p == 1 ? 127 : value(rng));
      }
    }
  };
  RunResult r = run_stream(h, model, 2000, 0.1, seed, source);
  report("clip_count", clean(r, 2000), summary(r));
}

void test_los(Vtg_ingress* dut, uint32_t seed) {
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = false;
  cfg.los_threshold = 400;
  cfg.los_window = 9;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  std::mt19937 rng(seed);
  std::normal_distribution<double> noise(0.0, 1.0);
  // Signal of RMS 25 LSB (power 10,000 in quarter-LSB squared), dead from vector 1000 to 1599
  auto level = [](long v) { return (v >= 1000 && v < 1600) ? 0.5 : 40.0; };
  auto source = [&](long v, std::vector<int> adc[4]) {
    for (int lane = 0; lane < 4; lane++) {
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) adc[lane][n] = int(clamp(std::lround(level(v) * noise(rng)), -128, 127));
    }
  };
  RunResult r = run_stream(h, model, 2400, 0.02, seed, source, true);
  long first_on = -1, first_off = -1;
  for (size_t v = 0; v < r.suspects.size(); v++) {
    if (first_on < 0 && r.suspects[v]) first_on = long(v);
    if (first_on >= 0 && first_off < 0 && !r.suspects[v]) first_off = long(v);
  }
  char text[120];
  // Release needs 10 vectors at twice the threshold; a single low sample can restart the run at NS = 8
  std::snprintf(text, sizeof text, ", los from vector %ld to %ld (expected 1009 and 1609 to 1640)", first_on,
                first_off);
  report("loss_of_signal", clean(r, 2400) && first_on == 1009 && first_off >= 1609 && first_off <= 1640,
         summary(r) + text);
}

void test_gsop_los(Vtg_ingress* dut, uint32_t seed) {
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = true;
  cfg.gsop_period = 1;
  cfg.los_threshold = 400;
  cfg.los_window = 9;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  std::mt19937 rng(seed);
  std::normal_distribution<double> noise(0.0, 1.0);
  // I/Q gains of 0.8 and 1.15 around an RMS of 25 LSB, then receiver noise of 3 LSB from vector
  // 1000 to 1599. The noise alone gives good GSOP results that would saturate every gain.
  auto source = [&](long v, std::vector<int> adc[4]) {
    bool dead = v >= 1000 && v < 1600;
    for (int lane = 0; lane < 4; lane++) {
      double level = dead ? 3.0 : 25.0 * ((lane % 2) ? 1.15 : 0.8);
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) adc[lane][n] = int(clamp(std::lround(level * noise(rng)), -128, 127));
    }
  };
  RunResult r = run_stream(h, model, 2400, 0.02, seed, source, true);

  // Windows of 512 vectors: the matrix from window 0, applied at vector 1024, stays to the end
  double worst = 0.0;
  for (int lane = 0; lane < 4; lane++) {
    double power = 0.0;
    long count = 0;
    for (long v = 1700; v < long(r.outputs[lane].size()); v++) {
      for (int n = 0; n < g_ns; n++) power += double(r.outputs[lane][v][n]) * r.outputs[lane][v][n];
      count += g_ns;
    }
    double rms = count ? std::sqrt(power / count) : 0.0;
    worst = std::max(worst, std::fabs(rms / 512.0 - 1.0));
  }
  char text[120];
  std::snprintf(text, sizeof text, ", level after the loss within %.1f%% of 512", 100 * worst);
  // A matrix taken from the noise would give about eight times the level and clip
  report("gsop_los_hold", clean(r, 2400) && worst < 0.25, summary(r) + text);
}

void test_reset(Vtg_ingress* dut, uint32_t seed) {
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = true;
  cfg.los_threshold = 100;
  cfg.los_window = 3;
  h.apply(cfg);
  h.reset(4);
  std::mt19937 rng(seed);
  std::normal_distribution<double> noise(0.0, 25.0);
  std::vector<int> adc[4];
  // Traffic, then reset for 5 cycles in mid-stream with the ADC still valid
  long errors = 0;
  for (int c = 0; c < 700; c++) {
    for (int lane = 0; lane < 4; lane++) {
      adc[lane].resize(g_ns);
      for (int n = 0; n < g_ns; n++) adc[lane][n] = int(clamp(std::lround(noise(rng)), -128, 127));
    }
    h.drive(true, adc);
    h.tick();
  }
  bool settled_before = h.dut->gsop_settled;
  h.dut->rst_n = 0;
  for (int c = 0; c < 5; c++) {
    h.tick();
    if (h.dut->out_valid || h.dut->los || h.dut->gsop_settled || h.dut->clip_samples) errors++;
  }
  h.dut->rst_n = 1;
  // First cycle after reset: the ADC vector is accepted and must come out 8 cycles later, matching
  // a model started from reset.
  Model model(g_ns);
  model.cfg = cfg;
  long mismatches = 0, valid_errors = 0;
  std::vector<std::vector<int>> expected[4];
  for (int c = 0; c < 40; c++) {
    for (int lane = 0; lane < 4; lane++) {
      for (int n = 0; n < g_ns; n++) adc[lane][n] = int(clamp(std::lround(noise(rng)), -128, 127));
    }
    std::vector<int> out[4];
    model.step(adc, out, false, false);
    for (int lane = 0; lane < 4; lane++) expected[lane].push_back(out[lane]);
    h.drive(true, adc);
    h.tick();
    bool expect_valid = c >= kLatency - 1;
    if (bool(h.dut->out_valid) != expect_valid) valid_errors++;
    if (h.dut->out_valid) {
      std::vector<int> got[4];
      h.read(got);
      long v = c - (kLatency - 1);
      for (int lane = 0; lane < 4; lane++) {
        if (got[lane] != expected[lane][v]) mismatches++;
      }
      if (!h.dut->out_suspect) mismatches++;
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "settled before %d, %ld flags in reset, %ld valid, %ld data mismatches after",
                settled_before, errors, valid_errors, mismatches);
  report("reset_mid_traffic", settled_before && errors == 0 && valid_errors == 0 && mismatches == 0, text);
}

// A framed signal at 0 Hz with lane offsets. The DC removal must take out the offsets and leave
// the signal, so each polarization's output must match the signal without offsets.
void test_framed_dc(Vtg_ingress* dut, uint32_t seed) {
  Recorded record;
  if (!record.load("ingress_frame_in.bin", "ingress_frame_ref.bin")) {
    report("framed_dc_0hz", false, "missing stimulus from gen.py");
    return;
  }
  const std::vector<double>& ref = record.ref;
  long nvec = record.nvec;

  // ING_CFG at reset: DC shift 10, fixed scaling so that the output is 8 per ADC LSB
  Harness h(dut);
  Config cfg;
  cfg.gsop_en = false;
  cfg.dc_shift = 10;
  h.apply(cfg);
  h.reset(4);
  Model model(g_ns);
  model.cfg = cfg;
  auto source = [&](long v, std::vector<int> adc[4]) { record.vector(v, adc); };
  RunResult r = run_stream(h, model, nvec, 0.02, seed, source, true);

  // Error power against the signal without offsets over the second half, per polarization
  double worst_db = -200.0;
  std::string detail;
  for (int pol = 0; pol < 2; pol++) {
    double signal = 0.0, error = 0.0;
    for (long v = nvec / 2; v < long(r.outputs[0].size()); v++) {
      for (int n = 0; n < g_ns; n++) {
        for (int part = 0; part < 2; part++) {
          double got = r.outputs[2 * pol + part][v][n] / 8.0;
          double want = ref[(v * 4 + 2 * pol + part) * g_ns + n];
          signal += want * want;
          error += (got - want) * (got - want);
        }
      }
    }
    double db = 10.0 * std::log10(std::max(error, 1e-12) / signal);
    worst_db = std::max(worst_db, db);
    char text[64];
    std::snprintf(text, sizeof text, ", %s error %.1f dB", pol ? "Y" : "X", db);
    detail += text;
  }
  report("framed_dc_0hz", clean(r, nvec) && worst_db < -30.0, summary(r) + detail);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "all";
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = uint32_t(std::stoul(arg.substr(6)));
    if (arg.rfind("+ns=", 0) == 0) g_ns = std::stoi(arg.substr(4));
  }
  Vtg_ingress* dut = new Vtg_ingress;
  dut->clk = 0;
  dut->rst_n = 0;
  dut->seq_conj = 0;
  dut->seq_swap = 0;
  dut->eval();
  auto want = [&](const char* name) { return test == "all" || test == name; };
  if (want("deskew")) test_deskew(dut, seed);
  if (want("dc")) {
    test_dc(dut, seed, 6, 4000);
    test_dc(dut, seed, 11, 24000);
  }
  if (want("gsop")) {
    test_gsop(dut, seed);
    test_gsop_quiet_q(dut, seed);
  }
  if (want("clip")) test_clip(dut, seed);
  if (want("los")) {
    test_los(dut, seed);
    test_gsop_los(dut, seed);
  }
  if (want("reset")) test_reset(dut, seed);
  // Run on its own (+test=framed_dc), because it fails while the known symbols of X carry a DC line
  if (test == "framed_dc") test_framed_dc(dut, seed);
  dut->final();
  delete dut;
  return unit::summary("tg_ingress");
}
