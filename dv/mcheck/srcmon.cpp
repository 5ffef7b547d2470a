// tg_srcmon against its model
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_srcmon.h"
#include "mcheck.h"
#include "tg_model_framing.h"
#include "tg_model_srcmon.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  tgm::SrcmonConfig config;
  long samples = 3000;
  int bubble_gap = 0;
  int lag = 0;               // Y copies X this many symbols later
  double copy = 0.0;         // share of Y symbols copied from X
  long restart_at = -1;
  bool change_window = false;
};

void run(Bench<Vtg_srcmon>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_srcmon& dut = bench.dut();
  const int nsym = args.ns / 2;
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);

  tgm::SrcmonConfig cfg = sc.config;
  dut.in_adv = 0;
  dut.cfg_win_log2 = cfg.win_log2;
  dut.cfg_src_thresh = cfg.thresh;
  dut.cfg_src_count = cfg.count;
  dut.seq_restart = 0;
  bench.reset();

  tgm::SrcmonModel model(args.ns);
  ValidPattern valid(seed + 4, sc.bubble_gap);
  std::vector<tgm::Sample> history;  // X symbols for the lagged copy

  Reporter corr, status;
  long compared = 0, loss_model = 0, loss_rtl = 0;
  bool pending = false, pending_restart = false, have_state = false;
  tgm::SrcmonState state;

  for (long sent = 0, c = 0; sent < sc.samples || pending; ++c) {
    // Vectors of the previous in_adv, as tg_mimo's output register presents them
    tgm::Vector x, y;
    if (pending) {
      for (int n = 0; n < nsym; ++n) {
        x.push_back(tgm::qpsk_symbol(static_cast<int>(rng() & 1), static_cast<int>(rng() & 1)));
        history.push_back(x.back());
        long source = static_cast<long>(history.size()) - 1 - sc.lag;
        if (source >= 0 && uniform(rng) < sc.copy) y.push_back(history[source]);
        else y.push_back(tgm::qpsk_symbol(static_cast<int>(rng() & 1), static_cast<int>(rng() & 1)));
      }
      if (history.size() > 64) history.erase(history.begin(), history.end() - 16);
      put_vector(dut.in_x_data, x);
      put_vector(dut.in_y_data, y);
    }

    bool adv = sent < sc.samples && valid.next();
    bool restart = sc.restart_at >= 0 && sent >= sc.restart_at && sent < sc.restart_at + 2;
    // The window length changes only in a cycle clear of both the in_adv and the read after it
    if (sc.change_window && !adv && !pending && rng() % 60 == 0) {
      cfg.win_log2 = static_cast<int>(rng() % 4);
      if (args.verbose) std::printf("  cycle %ld: window W %d from sample %ld\n", c, cfg.win_log2, sent);
    }
    dut.cfg_win_log2 = cfg.win_log2;
    dut.in_adv = adv;
    dut.seq_restart = adv && restart;
    bench.tick();

    bool edge = pending;
    if (edge) {
      state = model.step(x, y, cfg, pending_restart);
      have_state = true;
      loss_model += state.loss;
    }
    pending = adv;
    pending_restart = adv && restart;
    if (adv) ++sent;

    loss_rtl += dut.src_loss;
    if (!have_state) continue;
    ++compared;
    tgm::Bits bits = from_port(dut.mucma_corr, 7 * 32);
    bool corr_ok = true;
    for (int d = 0; d < 7; ++d) {
      int re = static_cast<int>(tgm::sign_extend(bits.get(32 * d, 16), 16));
      int im = static_cast<int>(tgm::sign_extend(bits.get(32 * d + 16, 16), 16));
      corr_ok &= re == state.corr[d].i && im == state.corr[d].q;
    }
    if (!corr_ok)
      corr.mismatch("cycle %ld: mucma_corr lag 0 model %s rtl (%d,%d)", c, hex_sample(state.corr[3]).c_str(),
                    static_cast<int>(tgm::sign_extend(bits.get(96, 16), 16)),
                    static_cast<int>(tgm::sign_extend(bits.get(112, 16), 16)));
    bool loss_now = edge && state.loss;
    if (state.ok != static_cast<bool>(dut.src_ok) || loss_now != static_cast<bool>(dut.src_loss))
      status.mismatch("cycle %ld: src_ok/src_loss model %d %d rtl %d %d", c, state.ok, loss_now, dut.src_ok,
                      dut.src_loss);
  }

  char note[96];
  std::snprintf(note, sizeof(note), "(%ld windows, %ld hits, %ld losses in the model, %ld from the design)",
                model.windows(), model.hits_seen(), loss_model, loss_rtl);
  score.group(sc.name + " mucma_corr", compared, corr.count(), note);
  score.group(sc.name + " src_ok/src_loss", compared, status.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_srcmon> bench(argc, argv);
  Score score("tg_srcmon");
  const long samples = args.vectors > 0 ? args.vectors : 3000;

  Scenario independent;
  independent.name = "independent";
  independent.samples = samples;
  independent.bubble_gap = 4;
  independent.change_window = true;
  run(bench, args, independent, args.seed * 3 + 1, score);

  Scenario partial;
  partial.name = "partial_lag_m2";
  partial.samples = samples;
  partial.lag = 2;
  partial.copy = 0.5;
  partial.config.win_log2 = 3;
  partial.config.thresh = 200;
  partial.bubble_gap = 3;
  run(bench, args, partial, args.seed * 3 + 2, score);

  Scenario identical;
  identical.name = "identical_restart";
  identical.samples = samples;
  identical.lag = 1;
  identical.copy = 1.0;
  identical.config.count = 3;
  identical.restart_at = samples / 2;
  identical.bubble_gap = 5;
  run(bench, args, identical, args.seed * 3 + 3, score);

  return score.finish();
}
