// tg_tr against its model
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtg_tr.h"
#include "mcheck.h"
#include "tg_model_tr.h"

using namespace mcheck;

namespace {

constexpr double kPi = 3.14159265358979323846;

// Raised-cosine QPSK at two samples per symbol, on a transmit clock offset by ppm. A DGD in symbols
// splits the principal states at angle dgd_angle, before the rotation.
class RaisedCosine {
 public:
  RaisedCosine(uint64_t seed, double ppm, double rotation, double noise, double dgd = 0.0, double dgd_angle = 0.0)
      : rng_(seed), ppm_(ppm), rotation_(rotation), noise_(noise), dgd_(dgd), dgd_angle_(dgd_angle) {
    start_ = 0.37 * (rng_() % 1000) / 1000.0;
  }

  // Sample k of both polarizations, 12-bit
  void sample(tgm::Sample& x, tgm::Sample& y) {
    double t = start_ + offset_ + 0.5 * k_ * (1.0 + ppm_ * 1e-6);
    ++k_;
    long centre = static_cast<long>(std::floor(t));
    while (static_cast<long>(symbols_.size()) + first_ <= centre + kSpan + 1) {
      std::array<double, 4> s;
      for (double& v : s) v = rng_() & 1 ? 1.0 : -1.0;
      symbols_.push_back(s);
    }
    while (first_ < centre - kSpan - 1) {
      symbols_.pop_front();
      ++first_;
    }
    // Fast and slow principal states, half the DGD each way
    double ca = std::cos(dgd_angle_), sa = std::sin(dgd_angle_);
    double fast[2] = {0, 0}, slow[2] = {0, 0};
    for (long m = centre - kSpan; m <= centre + kSpan + 1; ++m) {
      if (m < first_) continue;
      const std::array<double, 4>& s = symbols_[m - first_];
      double hf = pulse(t + dgd_ / 2 - m), hs = pulse(t - dgd_ / 2 - m);
      for (int c = 0; c < 2; ++c) {
        fast[c] += hf * (ca * s[c] + sa * s[c + 2]);
        slow[c] += hs * (-sa * s[c] + ca * s[c + 2]);
      }
    }
    double value[4];
    for (int c = 0; c < 2; ++c) {
      value[c] = ca * fast[c] - sa * slow[c];
      value[c + 2] = sa * fast[c] + ca * slow[c];
    }
    double cr = std::cos(rotation_), sr = std::sin(rotation_);
    double xi = cr * value[0] - sr * value[2], xq = cr * value[1] - sr * value[3];
    double yi = sr * value[0] + cr * value[2], yq = sr * value[1] + cr * value[3];
    x = tgm::saturate_sample(level(xi), level(xq));
    y = tgm::saturate_sample(level(yi), level(yq));
  }

  void set_dead(bool dead) { dead_ = dead; }
  void set_offset(double symbols) { offset_ = symbols; }

 private:
  static constexpr long kSpan = 16;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  double ppm_, rotation_, noise_, dgd_, dgd_angle_;
  double start_ = 0;
  double offset_ = 0;  // symbols added to every instant
  long k_ = 0;
  long first_ = 0;
  std::deque<std::array<double, 4>> symbols_;
  bool dead_ = false;

  static double pulse(double t) {
    const double beta = 0.1;
    double sinc = std::fabs(t) < 1e-9 ? 1.0 : std::sin(kPi * t) / (kPi * t);
    double d = 1.0 - 4.0 * beta * beta * t * t;
    double shape = std::fabs(d) < 1e-9 ? kPi / 4.0 : std::cos(kPi * beta * t) / d;
    return sinc * shape;
  }

  long level(double v) {
    double scaled = dead_ ? 0.0 : 512.0 * v;
    return std::lround(scaled + noise_ * gauss_(rng_));
  }
};

struct Scenario {
  std::string name;
  tgm::TrConfig config;
  long cycles = 12000;
  double ppm = 200.0;
  double rotation = 0.0;
  double noise = 0.0;
  bool idle_cycle = true;       // one idle cycle in every 1,024
  int bubble_gap = 0;           // extra random bubbles beside the idle cycle
  int suspect_rate = 0;
  double dgd = 0.0;             // symbols, principal states at dgd_angle
  double dgd_angle = 0.0;
  bool centroid = false;
  long freewheel_from = -1;     // cycles of seq_freewheel
  long freewheel_cycles = 0;
  long dead_from = -1;          // cycles of a dead input
  long dead_cycles = 0;
  long restart_at = -1;         // cycles of seq_restart
  int config_gap = 0;           // mean cycles between random changes of the loop and lock settings
  long jump_every = 0;          // cycles between jumps of the transmit clock by half a symbol
};

void run(Bench<Vtg_tr>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_tr& dut = bench.dut();
  const int ns = args.ns;
  std::mt19937_64 rng(seed);
  RaisedCosine source(seed + 3, sc.ppm, sc.rotation, sc.noise, sc.dgd, sc.dgd_angle);

  tgm::TrCycleInput in;
  in.config = sc.config;
  auto drive = [&]() {
    dut.in_valid = in.valid;
    dut.in_suspect = in.suspect;
    if (in.valid) {
      put_vector(dut.in_x_data, in.x);
      put_vector(dut.in_y_data, in.y);
    }
    dut.cfg_kp_shift = in.config.kp_shift;
    dut.cfg_ki_shift = in.config.ki_shift;
    dut.cfg_centroid_weight = in.config.centroid_weight;
    dut.cfg_lock_on = in.config.lock_on;
    dut.cfg_lock_off = in.config.lock_off;
    dut.mimo_centroid = static_cast<int8_t>(in.mimo_centroid);
    dut.mimo_lock = in.mimo_lock;
    dut.seq_restart = in.restart;
    dut.seq_freewheel = in.freewheel;
  };
  drive();
  bench.reset();

  tgm::TrModel model(ns);
  ValidPattern extra(seed + 1, sc.bubble_gap);

  Reporter data, flags, status;
  long data_compared = 0, flag_compared = 0, status_compared = 0, locked = 0, overflows = 0, underflows = 0;

  for (long c = 0; c < sc.cycles; ++c) {
    in.restart = sc.restart_at >= 0 && c >= sc.restart_at && c < sc.restart_at + 3;
    in.valid = !(sc.idle_cycle && c % 1024 == 1023) && extra.next() && !in.restart;
    in.freewheel = sc.freewheel_from >= 0 && c >= sc.freewheel_from && c < sc.freewheel_from + sc.freewheel_cycles;
    source.set_dead(sc.dead_from >= 0 && c >= sc.dead_from && c < sc.dead_from + sc.dead_cycles);
    if (sc.jump_every) source.set_offset(0.5 * (c / sc.jump_every));
    if (in.valid) {
      in.x.resize(ns);
      in.y.resize(ns);
      for (int n = 0; n < ns; ++n) source.sample(in.x[n], in.y[n]);
      in.suspect = sc.suspect_rate && rng() % sc.suspect_rate == 0;
    }
    if (sc.config_gap && rng() % sc.config_gap == 0) {
      static const int kp[] = {5, 6, 7}, ki[] = {3, 4, 5}, weight[] = {0, 16, 37};
      static const int on[] = {32768, 36000, 45875}, off[] = {12000, 16384, 24000};
      in.config.kp_shift = kp[rng() % 3];
      in.config.ki_shift = ki[rng() % 3];
      in.config.centroid_weight = weight[rng() % 3];
      in.config.lock_on = on[rng() % 3];
      in.config.lock_off = off[rng() % 3];
    }
    if (sc.centroid && rng() % 64 == 0) {
      in.mimo_lock = rng() % 4 != 0;
      in.mimo_centroid = static_cast<int>(rng() % 9) - 4;
    }

    drive();
    bench.tick();
    tgm::TrCycleOutput exp = model.cycle(in);

    ++flag_compared;
    if (exp.valid != static_cast<bool>(dut.out_valid)) {
      flags.mismatch("cycle %ld: out_valid model %d rtl %d", c, exp.valid, dut.out_valid);
    } else if (exp.valid) {
      if (exp.suspect != static_cast<bool>(dut.out_suspect))
        flags.mismatch("cycle %ld: out_suspect model %d rtl %d", c, exp.suspect, dut.out_suspect);
      ++data_compared;
      tgm::Vector x = get_vector(dut.out_x_data, ns);
      tgm::Vector y = get_vector(dut.out_y_data, ns);
      if (x != exp.x || y != exp.y) {
        bool in_x = x != exp.x;
        const tgm::Vector& e = in_x ? exp.x : exp.y;
        const tgm::Vector& r = in_x ? x : y;
        int lane = 0;
        while (lane < ns && e[lane] == r[lane]) ++lane;
        data.mismatch("cycle %ld: %s lane %d model %s rtl %s", c, in_x ? "X" : "Y", lane, hex_sample(e[lane]).c_str(),
                      hex_sample(r[lane]).c_str());
      }
    }

    ++status_compared;
    if (exp.lock) ++locked;
    if (exp.overflow) ++overflows;
    if (exp.underflow) ++underflows;
    int32_t freq = static_cast<int32_t>(static_cast<int16_t>(dut.tr_freq));
    if (exp.lock != static_cast<bool>(dut.tr_lock) || exp.fill != static_cast<int>(dut.repack_fill) ||
        exp.freq != freq || exp.overflow != static_cast<bool>(dut.repack_overflow) ||
        exp.underflow != static_cast<bool>(dut.repack_underflow))
      status.mismatch("cycle %ld: lock/fill/freq/over/under model %d %d %d %d %d rtl %d %d %d %d %d", c, exp.lock,
                      exp.fill, exp.freq, exp.overflow, exp.underflow, dut.tr_lock, dut.repack_fill, freq,
                      dut.repack_overflow, dut.repack_underflow);
  }

  char note[200];
  std::snprintf(note, sizeof(note),
                "(%ld pairs, %ld lock rises, %ld half-symbol steps, %ld locked cycles, fill up to %d, %ld overflows, %ld "
                "underflows in the model)",
                model.pairs_written(), model.lock_rises(), model.half_steps(), locked, model.max_fill(), overflows,
                underflows);
  score.group(sc.name + " data", data_compared, data.count(), note);
  score.group(sc.name + " valid/suspect", flag_compared, flags.count());
  score.group(sc.name + " status", status_compared, status.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_tr> bench(argc, argv);
  Score score("tg_tr");
  const long cycles = args.vectors > 0 ? args.vectors : 12000;

  // The re-packer fill bound is asserted unless the overflow is asked for, so that run stands alone
  bool overflow_run = false;
  for (int a = 1; a < argc; ++a) overflow_run = overflow_run || !std::strcmp(argv[a], "+tr_overflow_expected");

  Scenario plus;
  plus.name = "ppm_plus200";
  plus.cycles = cycles;
  plus.bubble_gap = 100;

  if (overflow_run) {
    // At +200 ppm without the idle cycle the loop locks and the surplus overflows the re-packer.
    // A faster clock is beyond the loop's pull-in at NS = 8 and never fills it.
    Scenario overflow = plus;
    overflow.name = "overflow";
    overflow.cycles = 4 * cycles;
    overflow.idle_cycle = false;
    overflow.bubble_gap = 0;
    run(bench, args, overflow, args.seed * 13 + 4, score);
    return score.finish();
  }

  run(bench, args, plus, args.seed * 13 + 1, score);

  Scenario minus = plus;
  minus.name = "ppm_minus200_noise";
  minus.ppm = -200.0;
  minus.rotation = 0.5;
  minus.noise = 40.0;
  minus.config.kp_shift = 7;
  minus.config.ki_shift = 5;
  minus.config.centroid_weight = 37;
  minus.centroid = true;
  minus.suspect_rate = 200;
  run(bench, args, minus, args.seed * 13 + 2, score);

  Scenario holdover = plus;
  holdover.name = "freewheel_dead_restart";
  holdover.freewheel_from = cycles / 4;
  holdover.freewheel_cycles = 200;
  holdover.dead_from = cycles / 2;
  holdover.dead_cycles = 400;
  holdover.restart_at = 3 * cycles / 4;
  run(bench, args, holdover, args.seed * 13 + 3, score);

  // A freewheel that spans a dead input and ends after it, as in a warm restart, where the
  // proportional path comes back while the lock is still down
  Scenario warm = plus;
  warm.name = "freewheel_over_dead";
  warm.bubble_gap = 7;
  warm.dead_from = cycles / 3;
  warm.dead_cycles = 600;
  warm.freewheel_from = cycles / 3 - 100;
  warm.freewheel_cycles = 1000;
  run(bench, args, warm, args.seed * 13 + 7, score);

  // Half-symbol DGD at 45 degrees, where the summed Gardner detector has no S-curve, with bubbles
  Scenario collapse = minus;
  collapse.name = "dgd_half_45";
  collapse.rotation = 0.0;
  collapse.dgd = 0.5;
  collapse.dgd_angle = kPi / 4;
  collapse.bubble_gap = 9;
  run(bench, args, collapse, args.seed * 13 + 6, score);

  // Loop gains, centroid weight and lock levels changed under traffic
  Scenario settings = plus;
  settings.name = "config_change";
  settings.config_gap = 700;
  settings.centroid = true;
  run(bench, args, settings, args.seed * 13 + 8, score);

  // Half-symbol jumps of the transmit clock leave the loop on the other zero of Q, where the
  // half-symbol test steps the NCO and the smoothers are negated
  Scenario jumps = plus;
  jumps.name = "half_symbol_jumps";
  jumps.jump_every = cycles / 4;
  run(bench, args, jumps, args.seed * 13 + 9, score);

  // An upstream that starves the output
  Scenario underflow = plus;
  underflow.name = "underflow";
  underflow.bubble_gap = 12;
  underflow.cycles = cycles / 2;
  run(bench, args, underflow, args.seed * 13 + 5, score);

  return score.finish();
}
