// tg_ingress against its model
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_ingress.h"
#include "mcheck.h"
#include "tg_model_ingress.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  tgm::IngressConfig config;
  long cycles = 4000;
  int bubble_gap = 0;
  double rms = 40.0;
  double hybrid_angle = 0.17;   // radians
  double gain_q = 0.8;
  double dc[4] = {3.0, -2.5, 1.25, -4.0};
  double clip_rate = 0.002;
  bool quiet_q = false;
  long deskew_at = 300;         // the pipeline is drained here and the delays set
  std::array<int, 4> deskew{{0, 3, 9, 15}};
  long dead_from = -1;          // ADC silent from this cycle on for dead_cycles
  long dead_cycles = 0;
  double dead_noise = 0.0;      // receiver noise in LSB RMS while dead, else codes -1 to 1
  int orient_rate = 0;          // about one orientation change in this many cycles
};

void run(Bench<Vtg_ingress>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_ingress& dut = bench.dut();
  const int ns = args.ns;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);

  tgm::IngressConfig config = sc.config;
  config.deskew = {{0, 0, 0, 0}};
  bool conj = sc.config.conj, swap = sc.config.swap;

  auto drive_config = [&]() {
    dut.cfg_deskew = (config.deskew[0] & 15) | (config.deskew[1] & 15) << 4 | (config.deskew[2] & 15) << 8 |
                     (config.deskew[3] & 15) << 12;
    dut.cfg_dc_shift = config.dc_shift;
    dut.cfg_gsop_en = config.gsop_en;
    dut.cfg_gsop_period = config.gsop_period;
    dut.cfg_conj = conj;
    dut.cfg_swap = swap;
    dut.seq_conj = 0;
    dut.seq_swap = 0;
    dut.cfg_los_threshold = config.los_threshold;
    dut.cfg_los_window = config.los_window;
  };
  dut.s_adc_valid = 0;
  drive_config();
  bench.reset();

  tgm::IngressCycleModel model(ns);
  ValidPattern valid(seed + 1, sc.bubble_gap);

  Reporter data, flags, status;
  long data_compared = 0, flag_compared = 0, status_compared = 0, los_cycles = 0;
  long drain_left = 0;

  for (long c = 0; c < sc.cycles; ++c) {
    // Deskew change on a drained pipeline, because the delay has no defined switching point
    if (c == sc.deskew_at) drain_left = tgm::IngressCycleModel::kLatency + 2;
    bool send = valid.next() && drain_left == 0;
    if (drain_left > 0 && --drain_left == 0) config.deskew = sc.deskew;
    if (sc.orient_rate && rng() % sc.orient_rate == 0) {
      if (rng() & 1) conj = !conj;
      else swap = !swap;
    }

    tgm::AdcVector adc;
    bool dead = sc.dead_from >= 0 && c >= sc.dead_from && c < sc.dead_from + sc.dead_cycles;
    for (int l = 0; l < 4; ++l) adc.lane[l].resize(ns);
    for (int n = 0; n < ns; ++n) {
      for (int p = 0; p < 2; ++p) {
        double i = (rng() & 1 ? 1.0 : -1.0) + 0.15 * gauss(rng);
        double q = (rng() & 1 ? 1.0 : -1.0) + 0.15 * gauss(rng);
        double qh = sc.gain_q * (q * std::cos(sc.hybrid_angle) + i * std::sin(sc.hybrid_angle));
        double level[2] = {sc.rms * i + sc.dc[2 * p], sc.rms * qh + sc.dc[2 * p + 1]};
        for (int h = 0; h < 2; ++h) {
          long v = std::lround(level[h]);
          if (dead) v = sc.dead_noise > 0.0 ? std::lround(sc.dead_noise * gauss(rng)) : static_cast<long>(rng() % 3) - 1;
          if (sc.clip_rate > 0 && std::generate_canonical<double, 32>(rng) < sc.clip_rate) v = rng() & 1 ? 127 : -128;
          if (sc.quiet_q && h == 1) v = 0;
          adc.lane[2 * p + h][n] = static_cast<int>(std::max(-128L, std::min(127L, v)));
        }
      }
    }

    tgm::Bits lanes[4] = {tgm::Bits(ns * 8), tgm::Bits(ns * 8), tgm::Bits(ns * 8), tgm::Bits(ns * 8)};
    for (int l = 0; l < 4; ++l)
      for (int n = 0; n < ns; ++n) lanes[l].set(n * 8, 8, static_cast<uint64_t>(adc.lane[l][n]) & 0xFF);
    to_port(dut.s_adc_xi_data, lanes[0]);
    to_port(dut.s_adc_xq_data, lanes[1]);
    to_port(dut.s_adc_yi_data, lanes[2]);
    to_port(dut.s_adc_yq_data, lanes[3]);
    dut.s_adc_valid = send;
    drive_config();
    bench.tick();

    tgm::IngressConfig model_config = config;
    model_config.conj = conj;
    model_config.swap = swap;
    tgm::IngressCycleOutput exp = model.cycle(send, adc, model_config);

    ++flag_compared;
    if (exp.valid != static_cast<bool>(dut.out_valid)) {
      flags.mismatch("cycle %ld: out_valid model %d rtl %d", c, exp.valid, dut.out_valid);
    } else if (exp.valid) {
      const tgm::IngressOutput& e = exp.vector;
      if (e.suspect != static_cast<bool>(dut.out_suspect))
        flags.mismatch("cycle %ld vector %ld: out_suspect model %d rtl %d", c, e.vector, e.suspect, dut.out_suspect);
      ++data_compared;
      tgm::Vector x = get_vector(dut.out_x_data, ns);
      tgm::Vector y = get_vector(dut.out_y_data, ns);
      if (x != e.samples.x || y != e.samples.y) {
        bool in_x = x != e.samples.x;
        const tgm::Vector& m = in_x ? e.samples.x : e.samples.y;
        const tgm::Vector& r = in_x ? x : y;
        int lane = 0;
        while (lane < ns && m[lane] == r[lane]) ++lane;
        data.mismatch("cycle %ld vector %ld: %s lane %d model %s rtl %s", c, e.vector, in_x ? "X" : "Y", lane,
                      hex_sample(m[lane]).c_str(), hex_sample(r[lane]).c_str());
      }
    }

    ++status_compared;
    if (exp.los) ++los_cycles;
    if (exp.clip != static_cast<int>(dut.clip_samples) || exp.los != static_cast<bool>(dut.los) ||
        exp.gsop_settled != static_cast<bool>(dut.gsop_settled))
      status.mismatch("cycle %ld: clip_samples/los/gsop_settled model %d %d %d rtl %d %d %d", c, exp.clip, exp.los,
                      exp.gsop_settled, dut.clip_samples, dut.los, dut.gsop_settled);
  }

  char note[96];
  std::snprintf(note, sizeof(note), "(%ld GSOP results, %ld applied, %ld cycles with los in the model)",
                model.model().gsop_results(), model.model().gsop_applied(), los_cycles);
  score.group(sc.name + " data", data_compared, data.count(), note);
  score.group(sc.name + " valid/suspect", flag_compared, flags.count());
  score.group(sc.name + " status", status_compared, status.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_ingress> bench(argc, argv);
  Score score("tg_ingress");
  const long cycles = args.vectors > 0 ? args.vectors : 4000;

  Scenario gsop;
  gsop.name = "gsop";
  gsop.config.dc_shift = 6;
  gsop.config.gsop_period = 0;
  gsop.config.los_threshold = 1000;
  gsop.config.los_window = 8;
  gsop.cycles = cycles;
  run(bench, args, gsop, args.seed * 11 + 1, score);

  Scenario bubbles = gsop;
  bubbles.name = "bubbles_orient_los";
  bubbles.config.dc_shift = 11;
  bubbles.bubble_gap = 4;
  bubbles.orient_rate = 60;
  bubbles.hybrid_angle = -0.12;
  bubbles.gain_q = 1.15;
  bubbles.dead_from = cycles / 2;
  bubbles.dead_cycles = 120;
  bubbles.deskew = {{15, 0, 7, 2}};
  run(bench, args, bubbles, args.seed * 11 + 2, score);

  // Receiver noise during a loss that spans several GSOP windows gives good results, which must
  // not be applied
  Scenario noise = gsop;
  noise.name = "los_noise_hold";
  noise.bubble_gap = 8;
  noise.dead_from = cycles / 4;
  noise.dead_cycles = 900;
  noise.dead_noise = 4.0;
  run(bench, args, noise, args.seed * 11 + 5, score);

  Scenario quiet = gsop;
  quiet.name = "quiet_q";
  quiet.quiet_q = true;
  quiet.cycles = cycles / 2;
  run(bench, args, quiet, args.seed * 11 + 3, score);

  Scenario fixed = gsop;
  fixed.name = "fixed_scaling";
  fixed.config.gsop_en = false;
  fixed.config.conj = true;
  fixed.config.swap = true;
  fixed.rms = 70.0;
  fixed.clip_rate = 0.02;
  fixed.cycles = cycles / 2;
  run(bench, args, fixed, args.seed * 11 + 4, score);

  return score.finish();
}
