// tg_mimo against its model
#include <cmath>
#include <cstdio>
#include <map>
#include <random>
#include <string>

#include "Vtg_mimo.h"
#include "mcheck.h"
#include "tg_model_framing.h"
#include "tg_model_mimo.h"

using namespace mcheck;

namespace {

// Two samples per symbol with a polarization rotation and noise
class SignalSource {
 public:
  SignalSource(int ns, tgm::Mode mode, double angle, double noise, double gain, uint64_t seed)
      : ns_(ns), mode_(mode), angle_(angle), noise_(noise), gain_(gain), rng_(seed), gauss_(0.0, 1.0) {
    last_[0] = draw();
    last_[1] = draw();
  }

  tgm::PolVector next() {
    tgm::PolVector v;
    for (int m = 0; m < ns_ / 2; ++m) {
      std::array<double, 4> now = {0, 0, 0, 0};
      tgm::Sample a = draw(), b = draw();
      double sym[2][2] = {{double(a.i), double(a.q)}, {double(b.i), double(b.q)}};
      double mid[2][2] = {{(last_[0].i + a.i) / 2.0, (last_[0].q + a.q) / 2.0},
                          {(last_[1].i + b.i) / 2.0, (last_[1].q + b.q) / 2.0}};
      last_[0] = a;
      last_[1] = b;
      (void)now;
      push(v, mid);
      push(v, sym);
    }
    return v;
  }

 private:
  int ns_;
  tgm::Mode mode_;
  double angle_, noise_, gain_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_;
  tgm::Sample last_[2];
  tgm::Sample held_;

 public:
  bool skew_ = false;  // Y one sample late

 private:

  tgm::Sample draw() {
    std::array<uint8_t, 4> bits;
    for (auto& b : bits) b = static_cast<uint8_t>(rng_() & 1);
    tgm::Sample s = mode_ == tgm::Mode::qpsk ? tgm::qpsk_symbol(bits[0], bits[1]) : tgm::qam16_symbol(bits);
    return tgm::Sample{s.i * 4096 / 4044, s.q * 4096 / 4044};
  }

  void push(tgm::PolVector& v, double s[2][2]) {
    double c = std::cos(angle_), sn = std::sin(angle_);
    for (int p = 0; p < 2; ++p) {
      double re = p == 0 ? c * s[0][0] - sn * s[1][0] : sn * s[0][0] + c * s[1][0];
      double im = p == 0 ? c * s[0][1] - sn * s[1][1] : sn * s[0][1] + c * s[1][1];
      re = gain_ * re + noise_ * gauss_(rng_);
      im = gain_ * im + noise_ * gauss_(rng_);
      tgm::Sample out = tgm::saturate_sample(std::lround(re), std::lround(im));
      if (p && skew_) std::swap(out, held_);
      (p ? v.y : v.x).push_back(out);
    }
  }
};

struct Scenario {
  std::string name;
  tgm::MimoConfig config;
  long vectors = 3000;
  int bubble_gap = 0;
  int suspect_rate = 0;
  double angle = 0.0;
  double noise = 30.0;
  double gain = 1.0;
  bool hold = false;
  bool y_restart = false;
  bool taps_reset = false;
  bool centering = false;
  bool step_changes = false;
  bool mucma = false;
  bool mucma_static = false;
  bool mucma_toggle = false;
  bool lock_release = false;  // the lock threshold drops to 0 now and then
  int shift_low = 3;          // range of the step exponent changes
  int shift_high = 8;
  long lock_open_at = 0;      // lock threshold 0 before this vector
  long reset_at = -1;         // one vector with seq_taps_reset
  long hold_until = 0;        // seq_hold on the vectors before this one
  bool mode_changes = false;  // CMA and RDE swap now and then
};

void run(Bench<Vtg_mimo>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_mimo& dut = bench.dut();
  const int ns = args.ns, nsym = ns / 2;
  std::mt19937_64 rng(seed);

  tgm::MimoInput in;
  in.config = sc.config;
  auto drive_config = [&]() {
    const tgm::MimoConfig& c = in.config;
    dut.cfg_mode = c.mode == tgm::Mode::qam16;
    dut.cfg_mu_shift = c.mu_shift;
    dut.cfg_cma_r2 = c.cma_r2;
    dut.cfg_rde_r2 = (uint64_t(c.rde_r2[2]) << 32) | (uint64_t(c.rde_r2[1]) << 16) | uint64_t(c.rde_r2[0]);
    dut.cfg_step_min = c.step_min;
    dut.cfg_step_max = c.step_max;
    dut.cfg_center_thresh = c.center_thresh;
    dut.cfg_mucma_gamma = c.mucma_gamma;
    dut.cfg_lock_thresh = c.lock_thresh;
    dut.seq_taps_reset = in.taps_reset;
    dut.seq_hold = in.hold;
    dut.seq_center_en = in.center_en;
    dut.seq_y_restart = in.y_restart;
    dut.seq_mucma_en = in.mucma_en;
  };
  auto drive_corr = [&]() {
    tgm::Bits corr(tgm::kLags * 32);
    for (int d = 0; d < tgm::kLags; ++d) {
      corr.set(32 * d, 16, static_cast<uint64_t>(in.mucma_corr[d].i) & 0xFFFF);
      corr.set(32 * d + 16, 16, static_cast<uint64_t>(in.mucma_corr[d].q) & 0xFFFF);
    }
    to_port(dut.mucma_corr, corr);
  };

  dut.in_valid = 0;
  dut.in_suspect = 0;
  drive_config();
  drive_corr();
  bench.reset();

  tgm::MimoModel model(ns);
  SignalSource source(ns, sc.config.mode, sc.angle, sc.noise, sc.gain, seed ^ 0x33);
  source.skew_ = sc.centering;
  ValidPattern valid(seed + 9, sc.bubble_gap);
  std::map<long, tgm::MimoOutput> expected;

  Reporter data, flags, status, saturation;
  long data_compared = 0, flag_compared = 0, status_compared = 0, saturation_compared = 0, lock_vectors = 0;
  long model_saturations = 0, rtl_saturations = 0;
  long sent = 0, gear_falls = 0;
  int hold_left = 0, restart_left = 0, reset_left = 0, release_left = 0;

  // tap_saturated follows its vector's output by one cycle and is low in every other cycle
  bool saturation_due = false;
  long saturation_block = -1;
  auto check_saturation = [&](long c) {
    ++saturation_compared;
    rtl_saturations += dut.tap_saturated;
    if (saturation_due != static_cast<bool>(dut.tap_saturated))
      saturation.mismatch("cycle %ld after block %ld: tap_saturated model %d rtl %d", c, saturation_block,
                          saturation_due, dut.tap_saturated);
    saturation_due = false;
  };

  long c = 0;
  for (; sent < sc.vectors || !expected.empty(); ++c) {
    bool commanding = in.taps_reset || in.y_restart;
    bool fire = sent < sc.vectors && (commanding || valid.next());
    if (fire) {
      tgm::PolVector v = source.next();
      in.x = v.x;
      in.y = v.y;
      in.suspect = sc.suspect_rate && rng() % sc.suspect_rate == 0;

      // Commands change only on valid vectors
      if (hold_left > 0) --hold_left;
      else if (sc.hold && rng() % 150 == 0) hold_left = 1 + static_cast<int>(rng() % 12);
      if (restart_left > 0) --restart_left;
      else if (sc.y_restart && rng() % 300 == 0) restart_left = 1 + static_cast<int>(rng() % 3);
      if (reset_left > 0) --reset_left;
      else if (sc.taps_reset && rng() % 900 == 0) reset_left = 1 + static_cast<int>(rng() % 3);
      in.hold = hold_left > 0 || sent < sc.hold_until;
      in.y_restart = restart_left > 0;
      in.taps_reset = reset_left > 0 || sent == sc.reset_at;
      if (sc.centering && sent == 0) in.center_en = true;
      if (sc.centering && rng() % 400 == 0) in.center_en = !in.center_en;
      if (sc.step_changes && rng() % 120 == 0)
        in.config.mu_shift = sc.shift_low + static_cast<int>(rng() % (sc.shift_high - sc.shift_low + 1));
      if (sc.mode_changes && rng() % 150 == 0)
        in.config.mode = in.config.mode == tgm::Mode::qpsk ? tgm::Mode::qam16 : tgm::Mode::qpsk;
      if (release_left > 0) --release_left;
      else if (sc.lock_release && rng() % 5000 == 0) release_left = 1 + static_cast<int>(rng() % 40);
      in.config.lock_thresh = release_left > 0 || sent < sc.lock_open_at ? 0 : sc.config.lock_thresh;
      if (sc.mucma_static && sent == 0) {
        int span = sc.centering ? 65536 : 8192;
        in.mucma_en = true;
        for (auto& corr : in.mucma_corr)
          corr = tgm::Sample{static_cast<int32_t>(rng() % span) - span / 2, static_cast<int32_t>(rng() % span) - span / 2};
        in.config.mucma_gamma = sc.centering ? 255 : 64;
      }
      if (sc.mucma_toggle && rng() % 30 == 0) in.mucma_en = !in.mucma_en;
      if (sc.mucma) {
        if (!sc.mucma_static && rng() % 100 == 0) in.mucma_en = !in.mucma_en;
        if (rng() % 8 == 0) {
          for (auto& corr : in.mucma_corr)
            corr = tgm::Sample{static_cast<int32_t>(rng() % 65536) - 32768, static_cast<int32_t>(rng() % 65536) - 32768};
          in.config.mucma_gamma = static_cast<int>(rng() % 256);
        }
      }
      drive_config();
      put_vector(dut.in_x_data, in.x);
      put_vector(dut.in_y_data, in.y);
      dut.in_suspect = in.suspect;
      int gear = model.gear();
      expected[c + 1] = model.step(in);
      gear_falls += model.gear() < gear;
      ++sent;
    }
    dut.in_valid = fire;
    bench.tick();
    if (fire) drive_corr();
    check_saturation(c);

    // Outputs two cycles after each valid vector
    auto it = expected.find(c);
    if (it == expected.end()) {
      ++flag_compared;
      if (dut.out_valid) flags.mismatch("cycle %ld: out_valid without a vector", c);
      continue;
    }
    const tgm::MimoOutput& exp = it->second;
    ++flag_compared;
    ++status_compared;
    if (exp.lock) ++lock_vectors;
    model_saturations += exp.tap_saturated;
    saturation_due = exp.tap_saturated;
    saturation_block = exp.block;
    if (!dut.out_valid) {
      flags.mismatch("cycle %ld block %ld: out_valid missing", c, exp.block);
    } else {
      if (exp.defined && exp.block >= 1) {
        ++data_compared;
        tgm::Vector x = get_vector(dut.out_x_data, nsym);
        tgm::Vector y = get_vector(dut.out_y_data, nsym);
        if (x != exp.x || y != exp.y) {
          bool in_x = x != exp.x;
          const tgm::Vector& e = in_x ? exp.x : exp.y;
          const tgm::Vector& r = in_x ? x : y;
          int lane = 0;
          while (lane < nsym && e[lane] == r[lane]) ++lane;
          data.mismatch("cycle %ld block %ld: %s lane %d model %s rtl %s", c, exp.block, in_x ? "X" : "Y", lane,
                        hex_sample(e[lane]).c_str(), hex_sample(r[lane]).c_str());
        }
      }
      if (exp.block >= 1 && exp.suspect != static_cast<bool>(dut.out_suspect))
        flags.mismatch("cycle %ld block %ld: out_suspect model %d rtl %d", c, exp.block, exp.suspect, dut.out_suspect);
    }
    int centroid = static_cast<int8_t>(dut.mimo_centroid);
    if (exp.lock != static_cast<bool>(dut.mimo_lock) || exp.centroid != centroid)
      status.mismatch("cycle %ld block %ld: lock/centroid model %d %d rtl %d %d", c, exp.block, exp.lock, exp.centroid,
                      dut.mimo_lock, centroid);
    expected.erase(it);
  }
  dut.in_valid = 0;
  bench.tick();
  check_saturation(c);

  char note[160];
  std::snprintf(note, sizeof(note),
                "(%ld updates, %ld restarts, %ld retries, %ld shifts, %ld locked vectors, %ld gear falls in the model)",
                model.updates(), model.restarts(), model.retries(), model.shifts(), lock_vectors, gear_falls);
  score.group(sc.name + " data", data_compared, data.count(), note);
  score.group(sc.name + " valid/suspect", flag_compared, flags.count());
  score.group(sc.name + " lock/centroid", status_compared, status.count());
  std::snprintf(note, sizeof(note), "(%ld pulses in the model, %ld from the design)", model_saturations, rtl_saturations);
  score.group(sc.name + " tap_saturated", saturation_compared, saturation.count(), note);
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_mimo> bench(argc, argv);
  Score score("tg_mimo");
  const long vectors = args.vectors > 0 ? args.vectors : 3000;

  Scenario cma;
  cma.name = "cma";
  cma.config.mu_shift = 5;
  cma.config.lock_thresh = 900;
  cma.vectors = vectors;
  cma.angle = 0.4;
  cma.bubble_gap = 4;
  cma.suspect_rate = 60;
  run(bench, args, cma, args.seed * 13 + 1, score);

  Scenario rde;
  rde.name = "rde";
  rde.config.mode = tgm::Mode::qam16;
  rde.config.mu_shift = 6;
  rde.config.rde_r2[0] = 6555;
  rde.config.rde_r2[1] = 32776;
  rde.config.rde_r2[2] = 58996;
  rde.config.lock_thresh = 2000;
  rde.vectors = vectors;
  rde.angle = -0.2;
  rde.noise = 15.0;
  rde.bubble_gap = 7;
  run(bench, args, rde, args.seed * 13 + 2, score);

  Scenario steady;
  steady.name = "mucma_static";
  steady.config.mu_shift = 5;
  steady.config.lock_thresh = 1500;
  steady.vectors = vectors;
  steady.angle = 0.7;
  steady.bubble_gap = 5;
  steady.mucma_static = true;
  run(bench, args, steady, args.seed * 13 + 9, score);

  Scenario corr_changes = steady;
  corr_changes.name = "mucma_corr";
  corr_changes.mucma = true;
  run(bench, args, corr_changes, args.seed * 13 + 8, score);

  Scenario toggles = steady;
  toggles.name = "mucma_enable";
  toggles.mucma_toggle = true;
  run(bench, args, toggles, args.seed * 13 + 7, score);

  // One command family at a time, then all together
  for (int k = 0; k < 7; ++k) {
    static const char* names[] = {"hold", "y_restart", "taps_reset", "centering", "mu_shift", "mucma", "commands"};
    Scenario sc;
    sc.name = names[k];
    sc.config.mu_shift = 5;
    sc.config.center_thresh = 3;
    sc.config.lock_thresh = 1500;
    sc.vectors = vectors;
    sc.angle = 0.7;
    sc.bubble_gap = 5;
    sc.hold = k == 0 || k == 6;
    sc.y_restart = k == 1 || k == 6;
    sc.taps_reset = k == 2 || k == 6;
    sc.centering = k == 3 || k == 6;
    sc.step_changes = k == 4 || k == 6;
    sc.mucma = k == 5 || k == 6;
    if (k == 3) {
      sc.config.center_thresh = 1;
      sc.angle = 1.1;
      sc.y_restart = true;
      sc.mucma_static = true;
    }
    run(bench, args, sc, args.seed * 13 + 10 + k, score);
  }

  // Per-tap step levels
  Scenario steps = cma;
  steps.name = "per_tap_steps";
  steps.config.step_min = 2;
  steps.config.step_max = 9;
  run(bench, args, steps, args.seed * 13 + 20, score);

  Scenario steps_hold = steps;
  steps_hold.name = "per_tap_steps_hold";
  steps_hold.config.mode = tgm::Mode::qam16;
  steps_hold.config.rde_r2[0] = 6555;
  steps_hold.config.rde_r2[1] = 32776;
  steps_hold.config.rde_r2[2] = 58996;
  steps_hold.config.step_min = 4;
  steps_hold.config.step_max = 7;
  steps_hold.hold = true;
  steps_hold.taps_reset = true;
  steps_hold.noise = 15.0;
  run(bench, args, steps_hold, args.seed * 13 + 21, score);

  // Register reset values, as the top level runs: per-tap steps from exponent 12 down to 2
  Scenario defaults;
  defaults.name = "register_defaults";
  defaults.config.mu_shift = 12;
  defaults.config.step_min = 2;
  defaults.config.step_max = 12;
  defaults.config.center_thresh = 24;
  defaults.config.mucma_gamma = 64;
  defaults.config.lock_thresh = 0x0C00;
  defaults.vectors = 2 * vectors;
  defaults.angle = 0.3;
  defaults.bubble_gap = 9;
  defaults.hold = true;
  defaults.centering = true;
  run(bench, args, defaults, args.seed * 13 + 22, score);

  // Acquisition gear on the fixed step: locks, falls and releases, with exponents on both sides
  // of the gear floor
  Scenario gear;
  gear.name = "gear";
  gear.config.mu_shift = 12;
  gear.config.lock_thresh = 7000;
  gear.vectors = 4 * vectors;
  gear.angle = 0.1;
  gear.bubble_gap = 6;
  gear.suspect_rate = 90;
  run(bench, args, gear, args.seed * 13 + 23, score);

  Scenario gear_commands = gear;
  gear_commands.name = "gear_commands";
  gear_commands.lock_release = true;
  gear_commands.angle = 0.6;
  gear_commands.hold = true;
  gear_commands.taps_reset = true;
  gear_commands.centering = true;
  gear_commands.config.center_thresh = 1;
  gear_commands.step_changes = true;
  gear_commands.shift_low = 6;
  gear_commands.shift_high = 14;
  run(bench, args, gear_commands, args.seed * 13 + 24, score);

  Scenario gear_centering = gear_commands;
  gear_centering.name = "gear_centering";
  gear_centering.angle = 1.1;
  gear_centering.hold = false;
  gear_centering.taps_reset = false;
  gear_centering.y_restart = true;
  gear_centering.mucma_static = true;
  gear_centering.lock_release = false;
  gear_centering.config.lock_thresh = 12000;
  run(bench, args, gear_centering, args.seed * 13 + 25, score);

  // CMA and RDE swapped in traffic, with the fixed and the per-tap step
  Scenario modes = steady;
  modes.name = "mode_changes";
  modes.mucma_static = false;
  modes.config.rde_r2[0] = 6555;
  modes.config.rde_r2[1] = 32776;
  modes.config.rde_r2[2] = 58996;
  modes.mode_changes = true;
  modes.hold = true;
  run(bench, args, modes, args.seed * 13 + 29, score);

  Scenario modes_steps = modes;
  modes_steps.name = "mode_changes_steps";
  modes_steps.config.step_min = 3;
  modes_steps.config.step_max = 9;
  run(bench, args, modes_steps, args.seed * 13 + 30, score);

  // First lock after a taps reset only within 8,192 adapting vectors: a threshold that opens
  // past the window, the same after a taps reset, and held vectors that do not count
  Scenario late = gear;
  late.name = "lock_window_late";
  late.lock_open_at = 8300;
  run(bench, args, late, args.seed * 13 + 26, score);

  Scenario after_reset = late;
  after_reset.name = "lock_window_reset";
  after_reset.reset_at = 9000;
  run(bench, args, after_reset, args.seed * 13 + 27, score);

  Scenario held = late;
  held.name = "lock_window_held";
  held.hold_until = 3000;
  run(bench, args, held, args.seed * 13 + 28, score);

  // Acquisition in 16QAM at the register defaults: CMA with Ra and the geared step for every tap
  // until the first lock, which opens only after two retries (starts 1 and 2), then RDE with
  // per-tap levels. The source splits evenly over both inputs.
  Scenario acquire;
  acquire.name = "acquisition_retries";
  acquire.config = defaults.config;
  acquire.config.mode = tgm::Mode::qam16;
  acquire.config.rde_r2[0] = 6555;
  acquire.config.rde_r2[1] = 32776;
  acquire.config.rde_r2[2] = 58996;
  acquire.config.lock_thresh = 7000;
  acquire.lock_open_at = 16500;
  acquire.vectors = 18000 + vectors;
  acquire.angle = 0.785;
  acquire.noise = 15.0;
  acquire.bubble_gap = 6;
  acquire.suspect_rate = 90;
  run(bench, args, acquire, args.seed * 13 + 31, score);

  // The same with held vectors, which neither count toward the window nor allow a retry, and a
  // taps reset that returns to start 0
  Scenario acquire_held = acquire;
  acquire_held.name = "acquisition_retries_held";
  acquire_held.hold = true;
  acquire_held.reset_at = 12000;
  acquire_held.config.mode = tgm::Mode::qpsk;
  acquire_held.config.lock_thresh = 1500;
  run(bench, args, acquire_held, args.seed * 13 + 32, score);

  Scenario loud;
  loud.name = "saturation";
  loud.config.mu_shift = 0;
  loud.config.lock_thresh = 100;
  loud.vectors = vectors / 2;
  loud.gain = 3.5;
  loud.noise = 200.0;
  loud.bubble_gap = 3;
  run(bench, args, loud, args.seed * 13 + 4, score);

  return score.finish();
}
