// tg_srcmon unit testbench
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtg_srcmon.h"
#include "Vtg_srcmon___024root.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using namespace unit;

constexpr int kLags = 7;
constexpr int kSkip = 8;
constexpr int kDecision = 11;
constexpr int kReport = 6;

// Scaled window results: c(d) re/im for d = -3..3, then px, py
struct Window {
  std::vector<double> values;
};

class Bench {
 public:
  Bench(VerilatedContext* context, int ns) : top_(new Vtg_srcmon{context}), nsym_(ns / 2) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->in_adv = 0;
    top_->seq_restart = 0;
    top_->cfg_win_log2 = 2;
    top_->cfg_src_thresh = 128;
    top_->cfg_src_count = 3;
    top_->eval();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Vtg_srcmon* top() { return top_; }

  void tick() {
    top_->eval();
    bool edge = top_->rootp->tg_srcmon__DOT__adv_q;
    top_->contextp()->timeInc(1);
    top_->clk = 1;
    top_->eval();
    top_->contextp()->timeInc(1);
    top_->clk = 0;
    top_->eval();
    if (top_->src_loss) loss_pulses_++;
    if (edge) {
      edges_++;
      ok_after_edge_.push_back(top_->src_ok);
      if (top_->rootp->tg_srcmon__DOT__scaled_valid_reg) {
        Window w;
        const uint32_t* corr = top_->mucma_corr.data();
        for (int i = 0; i < 2 * kLags; i++) w.values.push_back(double(get_signed_bits(corr, i * 16, 16)));
        w.values.push_back(double(top_->rootp->tg_srcmon__DOT__power_x_reg));
        w.values.push_back(double(top_->rootp->tg_srcmon__DOT__power_y_reg));
        windows_.push_back(w);
      }
    }
  }

  void reset() {
    top_->rst_n = 0;
    top_->in_adv = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    clear();
  }

  void restart() {
    top_->seq_restart = 1;
    top_->in_adv = 0;
    for (int i = 0; i < 3; i++) tick();
    top_->seq_restart = 0;
    clear();
  }

  void clear() {
    windows_.clear();
    ok_after_edge_.clear();
    loss_pulses_ = 0;
    edges_ = 0;
    advs_ = 0;
  }

  void set_block(const int16_t* block) {
    uint32_t* x = top_->in_x_data.data();
    uint32_t* y = top_->in_y_data.data();
    for (int n = 0; n < nsym_; n++) {
      set_bits(x, n * 24, 12, block[(0 * nsym_ + n) * 2]);
      set_bits(x, n * 24 + 12, 12, block[(0 * nsym_ + n) * 2 + 1]);
      set_bits(y, n * 24, 12, block[(1 * nsym_ + n) * 2]);
      set_bits(y, n * 24 + 12, 12, block[(1 * nsym_ + n) * 2 + 1]);
    }
  }

  // Block i is on the data inputs from the cycle after the i-th advance until the cycle after the next one
  void run(const std::vector<int16_t>& data, int vectors, double bubble_rate, uint32_t seed) {
    std::mt19937 rng(seed);
    std::uniform_real_distribution<double> uni(0.0, 1.0);
    const int stride = 2 * nsym_ * 2;
    int issued = 0;
    while (issued < vectors || top_->rootp->tg_srcmon__DOT__adv_q) {
      if (issued > 0) set_block(&data[size_t(issued - 1) * stride]);
      bool adv = issued < vectors && uni(rng) >= bubble_rate;
      top_->in_adv = adv;
      tick();
      if (adv) issued++;
    }
    top_->in_adv = 0;
    for (int i = 0; i < 3; i++) tick();
  }

  std::vector<Window>& windows() { return windows_; }
  std::vector<bool>& ok_after_edge() { return ok_after_edge_; }
  int loss_pulses() const { return loss_pulses_; }

 private:
  Vtg_srcmon* top_;
  int nsym_;
  std::vector<Window> windows_;
  std::vector<bool> ok_after_edge_;
  int loss_pulses_ = 0;
  int edges_ = 0;
  int advs_ = 0;
};

// The reference gives exact averages, the unit rounds them half up and saturates
double expected(double value, bool power) {
  double r = std::floor(value + 0.5);
  if (power) return std::min(65535.0, r);
  return std::max(-32768.0, std::min(32767.0, r));
}

bool hit(const std::vector<double>& w, int thresh) {
  for (int d = 0; d < kLags; d++) {
    double c2 = w[2 * d] * w[2 * d] + w[2 * d + 1] * w[2 * d + 1];
    if (256.0 * c2 > double(thresh) * w[14] * w[15]) return true;
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  int ns = 8;
  uint32_t seed = 1;
  std::string test = "all";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+ns=", 0) == 0) ns = std::atoi(arg.c_str() + 4);
    if (arg.rfind("+seed=", 0) == 0) seed = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
  }
  auto want = [&](const char* name) { return test == "all" || test == name; };
  auto params = load_params("srcmon_params.txt");
  const int vectors = int(params["vectors"]);
  Bench bench(context.get(), ns);

  // Correlation and power windows against the double-precision reference
  for (int mid_reset = 0; mid_reset < 2; mid_reset++) {
    if (!(mid_reset == 0 ? want("corr") : want("reset"))) continue;
    auto data = load<int16_t>("srcmon_correlated_in.bin");
    auto ref = load<double>("srcmon_correlated_ref.bin");
    bench.top()->cfg_win_log2 = params["corr_win_log2"];
    bench.reset();
    if (mid_reset) {
      // a reset in the middle of the stream, then the stream again from its start
      bench.run(data, vectors / 2, 0.3, seed + 11);
      bench.top()->rst_n = 0;
      bench.tick();
      bench.tick();
      bench.top()->rst_n = 1;
      bench.clear();
    }
    bench.run(data, vectors, 0.3, seed);
    const size_t fields = 2 * kLags + 2;
    // a window is reported six vectors after its last sample, and the stream stops there
    const int length = 1 << int(params["corr_win_log2"]);
    size_t ref_windows = 0;
    for (size_t w = 0; w < ref.size() / fields; w++) {
      if (kSkip + int(w + 1) * length - 1 + kReport <= vectors - 1) ref_windows++;
    }
    auto& got = bench.windows();
    int wrong = 0;
    double worst = 0;
    for (size_t w = 0; w < std::min(ref_windows, got.size()); w++) {
      for (size_t i = 0; i < fields; i++) {
        double want_value = expected(ref[w * fields + i], i >= 2 * kLags);
        double diff = std::fabs(got[w].values[i] - want_value);
        worst = std::max(worst, std::fabs(got[w].values[i] - ref[w * fields + i]));
        if (diff > 0) wrong++;
      }
    }
    report(mid_reset ? "reset_mid_stream" : "corr_windows", wrong == 0 && got.size() == ref_windows && ref_windows > 10,
           format("%zu windows (reference %zu), %d wrong values, max deviation %.2f", got.size(), ref_windows,
                  wrong, worst));
  }

  // Source loss on identical outputs, none on independent ones
  if (want("loss")) {
    const int thresh = 128;
    const int count = 3;
    const int win_log2 = int(params["loss_win_log2"]);
    bench.top()->cfg_win_log2 = win_log2;
    bench.top()->cfg_src_thresh = thresh;
    bench.top()->cfg_src_count = count;

    auto indep = load<int16_t>("srcmon_independent_in.bin");
    auto indep_ref = load<double>("srcmon_independent_ref.bin");
    bench.reset();
    bench.run(indep, vectors, 0.2, seed);
    int ref_hits = 0;
    for (size_t w = 0; w < indep_ref.size() / 16; w++) {
      std::vector<double> row(indep_ref.begin() + w * 16, indep_ref.begin() + (w + 1) * 16);
      ref_hits += hit(row, thresh);
    }
    bool ok_all = true;
    for (bool ok : bench.ok_after_edge()) ok_all = ok_all && ok;
    report("loss_independent", ok_all && bench.loss_pulses() == 0 && ref_hits == 0,
           format("src_ok held %d, %d pulses, %d reference hits", int(ok_all), bench.loss_pulses(), ref_hits));

    auto same = load<int16_t>("srcmon_identical_in.bin");
    auto same_ref = load<double>("srcmon_identical_ref.bin");
    bench.restart();
    bench.run(same, vectors, 0.2, seed + 3);
    int consecutive = 0;
    int declare_window = -1;
    for (size_t w = 0; w < same_ref.size() / 16 && declare_window < 0; w++) {
      std::vector<double> row(same_ref.begin() + w * 16, same_ref.begin() + (w + 1) * 16);
      consecutive = hit(row, thresh) ? consecutive + 1 : 0;
      if (consecutive >= count) declare_window = int(w);
    }
    int expect_edge = kSkip + (declare_window + 1) * (1 << win_log2) - 1 + kDecision;
    int first_low = -1;
    auto& oks = bench.ok_after_edge();
    for (size_t j = 0; j < oks.size(); j++) {
      if (!oks[j]) {
        first_low = int(j);
        break;
      }
    }
    bool stays_low = first_low >= 0;
    for (size_t j = first_low < 0 ? 0 : size_t(first_low); j < oks.size(); j++) stays_low = stays_low && !oks[j];
    report("loss_identical", first_low == expect_edge && stays_low && bench.loss_pulses() == 1,
           format("src_ok low after vector %d (expected %d), %d pulses", first_low, expect_edge,
                  bench.loss_pulses()));

    bench.restart();
    bool cleared = bench.top()->src_ok;
    const uint32_t* corr = bench.top()->mucma_corr.data();
    for (int i = 0; i < 2 * kLags; i++) cleared = cleared && get_signed_bits(corr, i * 16, 16) == 0;
    report("restart_clears", cleared, format("src_ok %d after seq_restart", int(bench.top()->src_ok)));
  }

  return summary("tg_srcmon");
}
