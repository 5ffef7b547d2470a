// tg_foe_prerotator against its model
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_foe_prerotator.h"
#include "mcheck.h"
#include "tg_model_foe.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  long cycles = 4000;
  int bubble_gap = 0;
  int suspect_rate = 0;
  int word_every = 50;        // a new word about this often
  int32_t word_span = 1 << 22;
  double rms = 512.0;
  long reset_at = -1;         // rst_n low for a few cycles here
  int restart_every = 0;      // seq_restart high for a few cycles about this often
};

void run(Bench<Vtg_foe_prerotator>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_foe_prerotator& dut = bench.dut();
  const int ns = args.ns;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);

  tgm::PreRotatorInput in;
  auto drive = [&]() {
    dut.in_valid = in.valid;
    dut.in_suspect = in.suspect;
    if (in.valid) {
      put_vector(dut.in_x_data, in.x);
      put_vector(dut.in_y_data, in.y);
    }
    dut.word = static_cast<uint32_t>(in.word) & 0xFFFFFF;
    dut.seq_restart = in.restart;
  };
  drive();
  bench.reset();

  tgm::PreRotatorModel model(ns);
  ValidPattern valid(seed + 2, sc.bubble_gap);
  Reporter data, flags;
  long data_compared = 0, flag_compared = 0;
  int restart_left = 0;

  for (long c = 0; c < sc.cycles; ++c) {
    in.valid = valid.next();
    if (in.valid) {
      in.x.clear();
      in.y.clear();
      for (int p = 0; p < 2; ++p)
        for (int k = 0; k < ns; ++k)
          (p ? in.y : in.x).push_back(tgm::saturate_sample(std::lround(sc.rms * gauss(rng)), std::lround(sc.rms * gauss(rng))));
      in.suspect = sc.suspect_rate && rng() % sc.suspect_rate == 0;
    }

    // Words across the whole range, the limits now and then
    if (rng() % sc.word_every == 0) {
      switch (rng() % 8) {
        case 0: in.word = (1 << 22) - 1; break;
        case 1: in.word = -(1 << 22); break;
        case 2: in.word = 0; break;
        default: in.word = static_cast<int32_t>(rng() % (2 * uint64_t(sc.word_span))) - sc.word_span;
      }
    }

    if (sc.restart_every && rng() % sc.restart_every == 0) restart_left = 1 + static_cast<int>(rng() % 4);
    in.restart = restart_left > 0;
    if (restart_left > 0) --restart_left;

    // Reset in mid-traffic, with a fresh model
    if (sc.reset_at >= 0 && c == sc.reset_at) {
      drive();
      bench.reset();
      model = tgm::PreRotatorModel(ns);
      continue;
    }

    drive();
    bench.tick();
    tgm::PreRotatorOutput exp = model.cycle(in);

    ++flag_compared;
    if (exp.valid != static_cast<bool>(dut.out_valid) || (exp.valid && exp.suspect != static_cast<bool>(dut.out_suspect))) {
      flags.mismatch("cycle %ld: out_valid/out_suspect model %d %d rtl %d %d", c, exp.valid, exp.suspect, dut.out_valid,
                     dut.out_suspect);
    } else if (exp.valid) {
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
  }

  char note[64];
  std::snprintf(note, sizeof(note), "(%ld vectors in the model)", model.vectors());
  score.group(sc.name + " data", data_compared, data.count(), note);
  score.group(sc.name + " valid/suspect", flag_compared, flags.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_foe_prerotator> bench(argc, argv);
  Score score("tg_foe_prerotator");
  const long cycles = args.vectors > 0 ? args.vectors : 4000;

  Scenario steady;
  steady.name = "words";
  steady.cycles = cycles;
  run(bench, args, steady, args.seed * 3 + 1, score);

  // Bubbles, suspect vectors, a word change in nearly every cycle, full-scale inputs, restarts and
  // a reset
  Scenario busy = steady;
  busy.name = "bubbles_reset";
  busy.bubble_gap = 3;
  busy.suspect_rate = 7;
  busy.word_every = 2;
  busy.rms = 1500.0;
  busy.reset_at = cycles / 2;
  busy.restart_every = 300;
  run(bench, args, busy, args.seed * 3 + 2, score);

  return score.finish();
}
