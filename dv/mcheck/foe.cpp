// tg_foe against its model
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_foe.h"
#include "mcheck.h"
#include "tg_model_foe.h"
#include "tg_model_framing.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  tgm::FoeConfig config;
  long cycles = 4000;
  int bubble_gap = 0;
  int suspect_rate = 0;
  double offset = 0.0;        // radians per symbol
  double noise = 40.0;
  double ratio = 1.0;         // spectrum power ratio P+/P-
  bool holds = false;
  long rerun_at = -1;         // coarse run dropped for a few cycles here
  long restart_at = -1;       // seq_restart high for a few cycles here
  int front_gap = 0;          // bubbles of the pre-rotator's input, counted by the estimator hold
  bool pilots = false;
  bool quiet_rise = true;     // zero symbols where the rising vector's error is measured
  int shift_period = 0;       // the loop shift steps between s and s+1 every this many cycles
};

void run(Bench<Vtg_foe>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_foe& dut = bench.dut();
  const int nsym = args.ns / 2;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);

  tgm::FoeCycleInput in;
  in.config = sc.config;
  auto drive = [&]() {
    dut.in_valid = in.valid;
    dut.in_suspect = in.suspect;
    if (in.valid) {
      put_vector(dut.in_x_data, in.x);
      put_vector(dut.in_y_data, in.y);
    }
    dut.spec_valid = in.spec_valid;
    dut.spec_pos = in.spec_pos;
    dut.spec_neg = in.spec_neg;
    dut.cfg_mode = in.config.mode == tgm::Mode::qam16;
    dut.cfg_kappa = static_cast<uint16_t>(in.config.kappa);
    dut.cfg_coarse_avg_log2 = in.config.coarse_avg_log2;
    dut.cfg_fine_shift = in.config.fine_shift;
    dut.cfg_disagree_bound = in.config.disagree_bound;
    dut.pilot_valid = in.pilot_valid;
    dut.pilot_lane_x = in.pilot_lane_x;
    dut.pilot_lane_y = in.pilot_lane_y;
    dut.seq_coarse_run = in.coarse_run;
    dut.seq_fine_en = in.fine_en;
    dut.seq_freq_hold = in.freq_hold;
    dut.seq_restart = in.restart;
    dut.front_valid = in.front_valid;
  };
  drive();
  bench.reset();

  tgm::FoeModel model(args.ns);
  ValidPattern valid(seed + 2, sc.bubble_gap);
  ValidPattern front(seed + 3, sc.front_gap);
  double phase[2] = {0.0, 1.0};
  long vectors = 0, since_spec = 0;
  int hold_left = 0;

  Reporter data, flags, status, word;
  long data_compared = 0, flag_compared = 0, status_compared = 0, locked = 0, word_changes = 0;
  int32_t last_word = 0;

  for (long c = 0; c < sc.cycles; ++c) {
    in.valid = valid.next();
    in.spec_valid = false;
    if (in.valid) {
      in.x.clear();
      in.y.clear();
      for (int p = 0; p < 2; ++p) {
        for (int k = 0; k < nsym; ++k) {
          std::array<uint8_t, 4> bits;
          for (auto& b : bits) b = static_cast<uint8_t>(rng() & 1);
          tgm::Sample s = sc.config.mode == tgm::Mode::qpsk ? tgm::qpsk_symbol(bits[0], bits[1]) : tgm::qam16_symbol(bits);
          phase[p] += sc.offset + 0.01 * gauss(rng);
          double co = std::cos(phase[p]), sn = std::sin(phase[p]);
          tgm::Sample sample = tgm::saturate_sample(std::lround(co * s.i - sn * s.q + sc.noise * gauss(rng)),
                                                    std::lround(sn * s.i + co * s.q + sc.noise * gauss(rng)));
          if (sc.quiet_rise && vectors >= 8 && vectors < 20) sample = tgm::Sample{};
          (p ? in.y : in.x).push_back(sample);
        }
      }
      in.suspect = sc.suspect_rate && rng() % sc.suspect_rate == 0;
      ++vectors;
      in.fine_en = vectors > 40;
      if (hold_left > 0) --hold_left;
      else if (sc.holds && rng() % 200 == 0) hold_left = 1 + static_cast<int>(rng() % 20);
      in.freq_hold = hold_left > 0;
    }

    // Spectrum sums, one block per six vectors or so
    if (++since_spec >= 6 && rng() % 3 == 0) {
      since_spec = 0;
      double base = 4.0e6 * (1.0 + 0.1 * gauss(rng));
      in.spec_valid = true;
      in.spec_pos = static_cast<uint32_t>(std::max(0.0, base * std::sqrt(sc.ratio)));
      in.spec_neg = static_cast<uint32_t>(std::max(0.0, base / std::sqrt(sc.ratio)));
    }
    in.restart = sc.restart_at >= 0 && c >= sc.restart_at && c < sc.restart_at + 8;
    in.front_valid = front.next();
    in.coarse_run = c >= 10 && !(sc.rerun_at >= 0 && c >= sc.rerun_at && c < sc.rerun_at + 5) && !in.restart;
    if (sc.shift_period > 0) in.config.fine_shift = sc.config.fine_shift + static_cast<int>((c / sc.shift_period) % 2);
    in.pilot_valid = sc.pilots;
    in.pilot_lane_x = sc.pilots ? 1 % nsym : 0;
    in.pilot_lane_y = sc.pilots ? 2 % nsym : 0;

    drive();
    bench.tick();
    tgm::FoeCycleOutput exp = model.cycle(in);

    ++flag_compared;
    if (exp.valid != static_cast<bool>(dut.out_valid)) {
      flags.mismatch("cycle %ld: out_valid model %d rtl %d", c, exp.valid, dut.out_valid);
    } else if (exp.valid) {
      if (exp.defined && exp.suspect != static_cast<bool>(dut.out_suspect))
        flags.mismatch("cycle %ld out vector %ld: out_suspect model %d rtl %d", c, exp.vector, exp.suspect,
                       dut.out_suspect);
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
          data.mismatch("cycle %ld out vector %ld: %s lane %d model %s rtl %s", c, exp.vector, in_x ? "X" : "Y", lane,
                        hex_sample(e[lane]).c_str(), hex_sample(r[lane]).c_str());
        }
      }
    }
    ++status_compared;
    if (exp.fine_lock) ++locked;
    if (exp.coarse_done != static_cast<bool>(dut.coarse_done) || exp.fine_lock != static_cast<bool>(dut.fine_lock) ||
        exp.fine_loop_lock != static_cast<bool>(dut.fine_loop_lock) || exp.disagree != static_cast<bool>(dut.disagree) || exp.foe_freq != dut.foe_freq)
      status.mismatch("cycle %ld: coarse_done/fine_lock/disagree/foe_freq model %d %d %d %08x rtl %d %d %d %08x", c,
                      exp.coarse_done, exp.fine_lock, exp.disagree, exp.foe_freq, dut.coarse_done, dut.fine_lock,
                      dut.disagree, dut.foe_freq);

    int32_t rtl_word = static_cast<int32_t>(tgm::sign_extend(dut.coarse_word, 24));
    if (exp.coarse_word != rtl_word)
      word.mismatch("cycle %ld: coarse_word model %d rtl %d", c, exp.coarse_word, rtl_word);
    word_changes += exp.coarse_word != last_word;
    last_word = exp.coarse_word;
  }

  char note[128];
  std::snprintf(note, sizeof(note), "(%ld coarse estimates, %ld loads, %ld transfers, %ld locked cycles in the model)",
                model.estimates(), model.loads(), model.transfers(), locked);
  score.group(sc.name + " data", data_compared, data.count(), note);
  score.group(sc.name + " valid/suspect", flag_compared, flags.count());
  score.group(sc.name + " status", status_compared, status.count());
  std::snprintf(note, sizeof(note), "(%ld word changes in the model)", word_changes);
  score.group(sc.name + " coarse word", status_compared, word.count(), note);
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_foe> bench(argc, argv);
  Score score("tg_foe");
  const long cycles = args.vectors > 0 ? args.vectors : 4000;

  Scenario qpsk;
  qpsk.name = "qpsk";
  qpsk.config.kappa = 16763;
  qpsk.config.coarse_avg_log2 = 2;
  qpsk.config.fine_shift = 7;
  qpsk.config.disagree_bound = 40;
  qpsk.cycles = cycles;
  qpsk.offset = 0.02;
  qpsk.ratio = 1.3;
  run(bench, args, qpsk, args.seed * 5 + 1, score);

  Scenario bubbles = qpsk;
  bubbles.name = "qpsk_bubbles_hold";
  bubbles.bubble_gap = 3;
  bubbles.suspect_rate = 40;
  bubbles.holds = true;
  bubbles.offset = -0.05;
  bubbles.ratio = 0.7;
  bubbles.rerun_at = cycles / 2;
  bubbles.restart_at = cycles * 3 / 4;
  bubbles.front_gap = 9;
  run(bench, args, bubbles, args.seed * 5 + 2, score);

  Scenario qam = qpsk;
  qam.name = "qam16_pilots";
  qam.config.mode = tgm::Mode::qam16;
  qam.config.fine_shift = 8;
  qam.config.coarse_avg_log2 = 4;
  qam.config.disagree_bound = 5;
  qam.offset = 0.03;
  qam.noise = 20.0;
  qam.pilots = true;
  qam.bubble_gap = 5;
  run(bench, args, qam, args.seed * 5 + 3, score);

  // An estimate below Rs/64, which starts the fine term instead of the word
  Scenario small = qpsk;
  small.name = "small_estimate";
  small.ratio = 1.05;
  small.offset = 0.01;
  small.rerun_at = cycles / 2;
  run(bench, args, small, args.seed * 5 + 5, score);

  // A fine term above Rs/64, which the word takes over
  Scenario transfer = qpsk;
  transfer.name = "transfer";
  transfer.offset = 0.12;
  run(bench, args, transfer, args.seed * 5 + 6, score);

  // Loop shift changed under a running loop, which takes effect a cycle later
  Scenario shift = qpsk;
  shift.name = "shift_change";
  shift.offset = 0.12;
  shift.shift_period = 7;
  run(bench, args, shift, args.seed * 5 + 7, score);

  // The first vector with seq_fine_en high, measured on live symbols
  Scenario rise = qpsk;
  rise.name = "fine_rise";
  rise.quiet_rise = false;
  rise.cycles = cycles / 4;
  run(bench, args, rise, args.seed * 5 + 4, score);

  return score.finish();
}
