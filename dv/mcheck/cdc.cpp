// tg_cdc against its model
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_cdc.h"
#include "Vtg_cdc___024root.h"
#include "mcheck.h"
#include "tg_model_cdc.h"

using namespace mcheck;

namespace {

enum class Coefficients { unit, dispersion, random };

struct Scenario {
  std::string name;
  Coefficients first = Coefficients::unit;
  Coefficients second = Coefficients::unit;
  long cycles = 3000;
  int bubble_gap = 0;
  int suspect_rate = 0;
  double rms = 512.0;
  long swap_at = -1;  // second bank loaded from here and swapped in
  long parity_at = -1;
  int tone_rate = 0;  // one full-scale tone burst in N vectors
  bool check_identity = false;
};

std::vector<uint32_t> make_coefficients(Coefficients kind, int n, std::mt19937_64& rng) {
  std::vector<uint32_t> c(n);
  double spread = 0.2 + 0.6 * (rng() % 1000) / 1000.0;
  for (int k = 0; k < n; ++k) {
    int re = 4096, im = 0;
    if (kind == Coefficients::dispersion) {
      double f = (k < n / 2 ? k : k - n) / static_cast<double>(n);
      double phase = spread * M_PI * n * f * f;
      re = static_cast<int>(std::lround(4095.0 * std::cos(phase)));
      im = static_cast<int>(std::lround(4095.0 * std::sin(phase)));
    } else if (kind == Coefficients::random) {
      re = static_cast<int>(rng() % 16384) - 8192;
      im = static_cast<int>(rng() % 16384) - 8192;
    }
    c[k] = (static_cast<uint32_t>(im & 0x3FFF) << 14) | static_cast<uint32_t>(re & 0x3FFF);
  }
  return c;
}

class Runner {
 public:
  Runner(Bench<Vtg_cdc>& bench, const Args& args, tgm::CdcModel& model) : bench_(bench), args_(args), model_(model) {}

  Reporter data, flags, spectrum, bank, readback, identity, parity;
  long parity_compared = 0, parity_pulses = 0;
  long data_compared = 0, flags_compared = 0, spec_compared = 0, bank_compared = 0, read_compared = 0;
  long identity_compared = 0;
  std::vector<tgm::PolVector> inputs;

  // One clock with the same inputs on both sides
  void step(tgm::CdcCycleInput in) {
    Vtg_cdc& dut = bench_.dut();
    const int ns = args_.ns;
    dut.rst_n = !in.reset;
    dut.csr_rst_n = !in.csr_reset;
    dut.in_valid = in.valid;
    dut.in_suspect = in.suspect;
    if (in.valid) {
      put_vector(dut.in_x_data, in.x);
      put_vector(dut.in_y_data, in.y);
    }
    dut.coef_addr = in.coef_addr;
    dut.coef_wr_en = in.coef_write;
    dut.coef_wr_data = in.coef_data;
    dut.swap_req = in.swap_req;
    dut.cfg_spec_lo = in.spec_lo;
    dut.cfg_spec_hi = in.spec_hi;
    bench_.tick();
    tgm::CdcCycleOutput exp = model_.cycle(in);
    long c = static_cast<long>(bench_.cycle());

    if (in.valid && !in.reset) inputs.push_back(tgm::PolVector{in.x, in.y});

    ++flags_compared;
    if (exp.valid != static_cast<bool>(dut.out_valid) ||
        (exp.valid && exp.suspect != static_cast<bool>(dut.out_suspect)))
      flags.mismatch("cycle %ld: out_valid/suspect model %d %d rtl %d %d (vector %ld)", c, exp.valid, exp.suspect,
                     dut.out_valid, dut.out_suspect, exp.vector);
    if (exp.valid && dut.out_valid && exp.defined) {
      ++data_compared;
      tgm::Vector x = get_vector(dut.out_x_data, ns);
      tgm::Vector y = get_vector(dut.out_y_data, ns);
      if (x != exp.x || y != exp.y) {
        int lane = 0;
        bool in_x = x != exp.x;
        const tgm::Vector& e = in_x ? exp.x : exp.y;
        const tgm::Vector& r = in_x ? x : y;
        while (lane < ns && e[lane] == r[lane]) ++lane;
        data.mismatch("cycle %ld vector %ld: %s lane %d model %s rtl %s", c, exp.vector, in_x ? "X" : "Y", lane,
                      hex_sample(e[lane]).c_str(), hex_sample(r[lane]).c_str());
      }
    }
    if (check_identity_ && dut.out_valid && exp.defined && exp.vector >= 0 &&
        exp.vector < static_cast<long>(inputs.size())) {
      ++identity_compared;
      tgm::Vector x = get_vector(dut.out_x_data, ns);
      tgm::Vector y = get_vector(dut.out_y_data, ns);
      const tgm::PolVector& src = inputs[exp.vector];
      int worst = 0;
      for (int k = 0; k < ns; ++k) {
        worst = std::max({worst, std::abs(x[k].i - src.x[k].i), std::abs(x[k].q - src.x[k].q),
                          std::abs(y[k].i - src.y[k].i), std::abs(y[k].q - src.y[k].q)});
      }
      if (worst > 1) identity.mismatch("cycle %ld vector %ld: off by %d LSB", c, exp.vector, worst);
    }

    ++spec_compared;
    if (exp.spec_valid != static_cast<bool>(dut.spec_valid) ||
        (exp.spec_defined && exp.spec_valid && (exp.spec_pos != dut.spec_pos || exp.spec_neg != dut.spec_neg)))
      spectrum.mismatch("cycle %ld: spec_valid %d/%d pos %u/%u neg %u/%u (model/rtl)", c, exp.spec_valid,
                        dut.spec_valid, exp.spec_pos, dut.spec_pos, exp.spec_neg, dut.spec_neg);
    if (!in.reset && !in.csr_reset) {
      ++bank_compared;
      if (exp.swap_pending != static_cast<bool>(dut.swap_pending) || exp.active_bank != static_cast<bool>(dut.active_bank))
        bank.mismatch("cycle %ld: swap_pending/active_bank model %d %d rtl %d %d", c, exp.swap_pending,
                      exp.active_bank, dut.swap_pending, dut.active_bank);
    }
    ++parity_compared;
    parity_pulses += exp.parity_err;
    if (exp.parity_err != static_cast<bool>(dut.parity_err) || exp.parity_index != dut.parity_index)
      parity.mismatch("cycle %ld: parity_err/index model %d %d rtl %d %d", c, exp.parity_err, exp.parity_index,
                      dut.parity_err, dut.parity_index);
    if (reading_) {
      ++read_compared;
      if (exp.coef_rd_data != dut.coef_rd_data)
        readback.mismatch("cycle %ld: coef_rd_data model %07x rtl %07x", c, exp.coef_rd_data, dut.coef_rd_data);
    }
  }

  void set_reading(bool on) { reading_ = on; }

  // Parity fault through the store's public bank vectors
  void flip(int bank, int position, int bit) {
    auto* root = bench_.dut().rootp;
    if (bank) root->tg_cdc__DOT__u_coef__DOT__bank1_reg[position] ^= 1u << bit;
    else root->tg_cdc__DOT__u_coef__DOT__bank0_reg[position] ^= 1u << bit;
    model_.flip_stored_bit(bank, position, bit);
  }
  void set_identity(bool on) { check_identity_ = on; }

 private:
  Bench<Vtg_cdc>& bench_;
  const Args& args_;
  tgm::CdcModel& model_;
  bool reading_ = false;
  bool check_identity_ = false;
};

void run(Bench<Vtg_cdc>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  const int ns = args.ns;
  const int n = 8 * ns;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, sc.rms);
  tgm::CdcModel model(ns);
  Runner run(bench, args, model);
  ValidPattern valid(seed + 5, sc.bubble_gap);

  tgm::CdcCycleInput idle;
  idle.spec_lo = static_cast<int>(rng() % n);
  idle.spec_hi = static_cast<int>(rng() % n);
  if (rng() % 4 == 0) std::swap(idle.spec_lo, idle.spec_hi);

  // Both resets
  for (int k = 0; k < 4; ++k) {
    tgm::CdcCycleInput in = idle;
    in.reset = in.csr_reset = true;
    run.step(in);
  }

  // Load the inactive bank and read it back
  std::vector<uint32_t> first = make_coefficients(sc.first, n, rng);
  std::vector<uint32_t> second = make_coefficients(sc.second, n, rng);
  for (int k = 0; k < n; ++k) {
    tgm::CdcCycleInput in = idle;
    in.coef_addr = k;
    in.coef_write = true;
    in.coef_data = first[k];
    run.step(in);
  }
  for (int k = 0; k <= n; ++k) {
    tgm::CdcCycleInput in = idle;
    in.coef_addr = k % n;
    run.set_reading(k > 0);
    run.step(in);
  }
  run.set_reading(false);
  {
    tgm::CdcCycleInput in = idle;
    in.swap_req = true;
    run.step(in);
  }
  run.set_identity(sc.check_identity);

  // Traffic, with the second bank written and swapped in under way
  long loaded = 0;
  int tone_left = 0;
  double tone_step = 0.0, tone_phase = 0.0;
  for (long c = 0; c < sc.cycles; ++c) {
    tgm::CdcCycleInput in = idle;
    in.valid = valid.next();

    // The parity fault is placed while no block reads its coefficients
    if (sc.parity_at >= 0 && c >= sc.parity_at - 48 && c < sc.parity_at) in.valid = false;
    if (in.valid) {
      in.suspect = sc.suspect_rate && rng() % sc.suspect_rate == 0;
      bool loud = rng() % 23 == 0;
      if (tone_left == 0 && sc.tone_rate && rng() % sc.tone_rate == 0) {
        tone_left = 10;
        tone_step = 2.0 * M_PI * static_cast<double>(rng() % n) / n;
      }
      for (int k = 0; k < ns; ++k) {
        auto draw = [&]() {
          double v = loud ? ((rng() & 1) ? 2047.0 : -2048.0) : std::round(gauss(rng));
          return static_cast<int>(std::max(-2048.0, std::min(2047.0, v)));
        };
        if (tone_left > 0) {
          tone_phase += tone_step;
          int re = static_cast<int>(std::lround(2047.0 * std::cos(tone_phase)));
          int im = static_cast<int>(std::lround(2047.0 * std::sin(tone_phase)));
          in.x.push_back(tgm::Sample{re, im});
          in.y.push_back(tgm::Sample{im, re});
        } else {
          in.x.push_back(tgm::Sample{draw(), draw()});
          in.y.push_back(tgm::Sample{draw(), draw()});
        }
      }
      if (tone_left > 0) --tone_left;
    }
    if (c == sc.parity_at) {
      run.flip(bench.dut().active_bank, static_cast<int>(rng() % n), static_cast<int>(rng() % 29));
      run.flip(bench.dut().active_bank, static_cast<int>(rng() % n), static_cast<int>(rng() % 29));
      run.flip(bench.dut().active_bank, static_cast<int>(rng() % n), static_cast<int>(rng() % 29));
    }
    if (sc.swap_at >= 0 && c >= sc.swap_at && loaded <= n) {
      if (loaded < n) {
        in.coef_addr = static_cast<int>(loaded);
        in.coef_write = true;
        in.coef_data = second[loaded];
      } else {
        in.swap_req = true;
      }
      ++loaded;
    }
    run.step(in);
  }

  // Drain
  for (int k = 0; k < 64; ++k) run.step(idle);

  char note[96];
  std::snprintf(note, sizeof(note), "(banks used: %zu blocks, %ld with Y saturation)", model.block_banks().size(),
                model.saturated_blocks());
  score.group(sc.name + " data", run.data_compared, run.data.count(), note);
  score.group(sc.name + " valid/suspect", run.flags_compared, run.flags.count());
  score.group(sc.name + " spectrum", run.spec_compared, run.spectrum.count());
  score.group(sc.name + " bank state", run.bank_compared, run.bank.count());
  score.group(sc.name + " readback", run.read_compared, run.readback.count());
  if (sc.parity_at >= 0) {
    std::snprintf(note, sizeof(note), "(%ld pulses in the model)", run.parity_pulses);
    score.group(sc.name + " parity", run.parity_pulses > 0 ? run.parity_compared : 0, run.parity.count(), note);
  }
  if (sc.check_identity) score.group(sc.name + " unit identity", run.identity_compared, run.identity.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_cdc> bench(argc, argv);
  Score score("tg_cdc");
  const long cycles = args.vectors > 0 ? args.vectors : 3000;

  Scenario unit;
  unit.name = "unit";
  unit.cycles = cycles;
  unit.check_identity = true;
  run(bench, args, unit, args.seed * 17 + 1, score);

  Scenario dispersion;
  dispersion.name = "dispersion";
  dispersion.first = Coefficients::dispersion;
  dispersion.second = Coefficients::dispersion;
  dispersion.cycles = cycles;
  dispersion.bubble_gap = 5;
  dispersion.suspect_rate = 40;
  dispersion.swap_at = cycles / 3;
  run(bench, args, dispersion, args.seed * 17 + 2, score);

  Scenario loud;
  loud.name = "random_gain";
  loud.first = Coefficients::random;
  loud.second = Coefficients::unit;
  loud.cycles = cycles;
  loud.bubble_gap = 3;
  loud.rms = 900.0;
  loud.swap_at = cycles / 2;
  loud.parity_at = cycles / 4;
  loud.tone_rate = 30;
  run(bench, args, loud, args.seed * 17 + 3, score);

  return score.finish();
}
