// tg_cpr against its model
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_cpr.h"
#include "mcheck.h"
#include "tg_model_cpr.h"
#include "tg_model_framing.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  tgm::CprConfig config;
  long vectors = 2000;
  int bubble_gap = 0;
  int suspect_rate = 0;
  double snr_noise = 60.0;    // noise RMS per component
  double linewidth = 0.014;   // phase step RMS per symbol, radians
  double frequency = 0.0;     // residual, radians per symbol
  bool noise_only = false;
  long restart_at = -1;
  long excursion_period = 0;  // vectors between excursions of Y, none at 0
  double excursion = 0.0;     // extra phase of Y over 8 symbols, radians
};

void run(Bench<Vtg_cpr>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_cpr& dut = bench.dut();
  const int nsym = args.ns / 2;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);

  dut.in_valid = 0;
  dut.in_suspect = 0;
  dut.cfg_mode = sc.config.mode == tgm::Mode::qam16;
  dut.cfg_cpr_window = sc.config.window;
  dut.cfg_lock_thresh = sc.config.lock_thresh;
  dut.seq_restart = 0;
  bench.reset();

  tgm::CprModel model(args.ns, sc.config);
  ValidPattern valid(seed + 1, sc.bubble_gap);
  double phase[2] = {0.3 + 6.0 * (rng() % 1000) / 1000.0, -1.0 + 6.0 * (rng() % 1000) / 1000.0};

  Reporter data, flags;
  long data_compared = 0, flag_compared = 0, locked = 0, doubtful = 0;
  bool restart = false;

  for (long sent = 0; sent < sc.vectors;) {
    if (!valid.next()) {
      dut.in_valid = 0;
      bench.tick();
      ++flag_compared;
      if (dut.out_valid) flags.mismatch("bubble after vector %ld: out_valid", sent - 1);
      continue;
    }

    tgm::CprInput in;
    for (int p = 0; p < 2; ++p) {
      for (int k = 0; k < nsym; ++k) {
        std::array<uint8_t, 4> bits;
        for (auto& b : bits) b = static_cast<uint8_t>(rng() & 1);
        tgm::Sample s = sc.config.mode == tgm::Mode::qpsk ? tgm::qpsk_symbol(bits[0], bits[1]) : tgm::qam16_symbol(bits);
        phase[p] += sc.linewidth * gauss(rng) + sc.frequency;
        double turn = phase[p];
        if (p == 1 && sc.excursion_period > 0 && sent > 100 && sent % sc.excursion_period == 0 && k < 8) turn += sc.excursion;
        if (p == 1 && sc.excursion_period > 0 && sent > 100 && sent % sc.excursion_period == 1 && k + nsym < 8)
          turn += sc.excursion;
        double c = std::cos(turn), sn = std::sin(turn);
        double re = c * s.i - sn * s.q + sc.snr_noise * gauss(rng);
        double im = sn * s.i + c * s.q + sc.snr_noise * gauss(rng);
        if (sc.noise_only) {
          re = 500.0 * gauss(rng);
          im = 500.0 * gauss(rng);
        }
        (p ? in.y : in.x).push_back(tgm::saturate_sample(std::lround(re), std::lround(im)));
      }
    }
    in.suspect = sc.suspect_rate && rng() % sc.suspect_rate == 0;
    if (sc.restart_at >= 0 && sent == sc.restart_at) restart = true;
    if (sc.restart_at >= 0 && sent == sc.restart_at + 3) restart = false;
    in.restart = restart;

    put_vector(dut.in_x_data, in.x);
    put_vector(dut.in_y_data, in.y);
    dut.in_suspect = in.suspect;
    dut.seq_restart = in.restart;
    dut.in_valid = 1;
    bench.tick();
    tgm::CprOutput exp = model.step(in);
    ++sent;

    ++flag_compared;
    if (exp.lock) ++locked;
    if (exp.lock && exp.suspect) ++doubtful;
    if (!dut.out_valid) {
      flags.mismatch("vector %ld: out_valid missing", sent - 1);
      continue;
    }
    if (exp.lock != static_cast<bool>(dut.cpr_lock) || exp.suspect != static_cast<bool>(dut.out_suspect))
      flags.mismatch("vector %ld (out %ld): lock/suspect model %d %d rtl %d %d", sent - 1, exp.vector, exp.lock,
                     exp.suspect, dut.cpr_lock, dut.out_suspect);
    if (exp.defined) {
      ++data_compared;
      tgm::Vector x = get_vector(dut.out_x_data, nsym);
      tgm::Vector y = get_vector(dut.out_y_data, nsym);
      if (x != exp.x || y != exp.y) {
        bool in_x = x != exp.x;
        const tgm::Vector& e = in_x ? exp.x : exp.y;
        const tgm::Vector& r = in_x ? x : y;
        int lane = 0;
        while (lane < nsym && e[lane] == r[lane]) ++lane;
        data.mismatch("out vector %ld: %s lane %d model %s rtl %s", exp.vector, in_x ? "X" : "Y", lane,
                      hex_sample(e[lane]).c_str(), hex_sample(r[lane]).c_str());
      }
    }
  }

  if (sc.excursion_period > 0 && doubtful == 0) flags.mismatch("no vector flagged while the model is locked");
  char note[96];
  std::snprintf(note, sizeof(note), "(%ld locked vectors in the model, %ld of them flagged)", locked, doubtful);
  score.group(sc.name + " data", data_compared, data.count(), note);
  score.group(sc.name + " lock/suspect", flag_compared, flags.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_cpr> bench(argc, argv);
  Score score("tg_cpr");
  const long vectors = args.vectors > 0 ? args.vectors : 2000;

  Scenario ref;
  ref.name = "qpsk_w10";
  ref.config.window = 10;
  ref.vectors = vectors;
  run(bench, args, ref, args.seed * 7 + 1, score);

  Scenario wide = ref;
  wide.name = "qpsk_w15_bubbles";
  wide.config.window = 15;
  wide.snr_noise = 110.0;
  wide.frequency = 0.0012;
  wide.bubble_gap = 3;
  wide.suspect_rate = 50;
  run(bench, args, wide, args.seed * 7 + 2, score);

  Scenario narrow = ref;
  narrow.name = "qpsk_w0_w3";
  narrow.config.window = args.seed & 1 ? 3 : 0;
  narrow.snr_noise = 40.0;
  run(bench, args, narrow, args.seed * 7 + 3, score);

  Scenario restart = ref;
  restart.name = "restart";
  restart.restart_at = vectors / 2;
  restart.bubble_gap = 6;
  run(bench, args, restart, args.seed * 7 + 4, score);

  Scenario qam;
  qam.name = "qam16_w12";
  qam.config.mode = tgm::Mode::qam16;
  qam.config.window = 12;
  qam.config.lock_thresh = 8192;
  qam.snr_noise = 25.0;
  qam.vectors = vectors;
  qam.bubble_gap = 5;
  run(bench, args, qam, args.seed * 7 + 5, score);

  // Eight Y symbols turned by 45 degrees every 97 vectors flag vectors while the lock holds
  Scenario excursion = qam;
  excursion.name = "qam16_excursions";
  excursion.config.window = 8;
  excursion.config.lock_thresh = 13491;
  excursion.snr_noise = 50.0;
  excursion.excursion_period = 97;
  excursion.excursion = M_PI / 4;
  run(bench, args, excursion, args.seed * 7 + 7, score);

  Scenario noise = ref;
  noise.name = "noise";
  noise.noise_only = true;
  run(bench, args, noise, args.seed * 7 + 6, score);

  return score.finish();
}
