// tg_frm testbench: replays the cases written by gen.py and compares every step with the model
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "Vtg_frm.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using namespace unit;

struct Bench {
  Vtg_frm* dut;
  VerilatedContext* ctx;
  void tick() {
    dut->clk = 0;
    dut->eval();
    ctx->timeInc(1);
    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);
  }
};


bool run_case(Bench& b, const std::string& name, int nsym) {
  const auto stim = read_lines("frm_" + name + ".stim");
  const auto exp = read_lines("frm_" + name + ".exp");
  if (stim.empty() || exp.empty()) {
    std::printf("%s: missing stimulus\n", name.c_str());
    return false;
  }
  Vtg_frm* d = b.dut;
  int thresh = 0, lock_hits = 0, loss_misses = 0;
  std::sscanf(stim[0].c_str(), "%d %d %d", &thresh, &lock_hits, &loss_misses);
  d->rst_n = 0;
  d->in_valid = 0;
  d->seq_hunt_en = 0;
  d->cfg_mode = 0;
  d->cfg_hunt_thresh = thresh;
  d->cfg_lock_hits = lock_hits;
  d->cfg_loss_misses = loss_misses;
  for (int i = 0; i < 4; ++i) b.tick();
  d->rst_n = 1;
  std::size_t step = 0;
  int errors = 0;
  int blocks = 0;
  int slips = 0;
  int locked_steps = 0;
  for (std::size_t line = 1; line < stim.size(); ++line) {
    std::istringstream is(stim[line]);
    int valid = 0, suspect = 0, hunt = 0;
    is >> valid >> suspect >> hunt;
    d->in_valid = valid;
    d->in_suspect = suspect;
    d->seq_hunt_en = hunt;
    for (int lane = 0; lane < 2 * nsym; ++lane) {
      std::string word;
      is >> word;
      const uint64_t value = std::strtoull(word.c_str(), nullptr, 16);
      if (lane < nsym) {
        put(d->in_x_data, lane * 24, 24, value);
      } else {
        put(d->in_y_data, (lane - nsym) * 24, 24, value);
      }
    }
    b.tick();
    if (!valid) {
      if (d->out_valid || d->slip) {
        if (errors++ < 5) std::printf("%s: output on a bubble\n", name.c_str());
      }
      continue;
    }
    if (step >= exp.size()) break;
    std::istringstream es(exp[step]);
    int v = 0, lock = 0, hyp = 0, lane_x = 0, lane_y = 0, out_valid = 0;
    es >> v >> lock >> hyp >> lane_x >> lane_y >> out_valid;
    bool bad = (d->frm_lock != lock) || (d->frm_hypothesis != hyp) || (d->out_valid != out_valid) ||
               (d->pilot_valid != lock);
    if (lock && (d->pilot_lane_x != lane_x || d->pilot_lane_y != lane_y)) bad = true;
    locked_steps += lock;
    if (out_valid && !bad) {
      int sus = 0, header = 0, last = 0, slip = 0;
      std::string xref, yref;
      es >> sus >> header >> last >> slip >> xref >> yref;
      bad |= (d->out_suspect != sus) || (d->out_header != header) || (d->out_last != last) ||
             (d->slip != slip);
      const auto xlanes = lanes_of_hex(xref, nsym);
      const auto ylanes = lanes_of_hex(yref, nsym);
      for (int lane = 0; lane < nsym; ++lane) {
        bad |= get(d->out_x_ref, 2 * lane, 2) != static_cast<uint64_t>(xlanes[lane]);
        bad |= get(d->out_y_ref, 2 * lane, 2) != static_cast<uint64_t>(ylanes[lane]);
      }
      for (int lane = 0; lane < 2 * nsym; ++lane) {
        std::string word;
        es >> word;
        const uint64_t value = std::strtoull(word.c_str(), nullptr, 16);
        const uint64_t got = (lane < nsym) ? get(d->out_x_data, lane * 24, 24)
                                           : get(d->out_y_data, (lane - nsym) * 24, 24);
        bad |= (got != value);
      }
      blocks++;
      slips += slip;
    } else if (!out_valid && d->slip) {
      bad = true;
    }
    if (bad && errors++ < 5) {
      std::printf("%s: step %zu mismatch: lock %d/%d hyp %d/%d valid %d/%d lanes %d,%d/%d,%d\n",
                  name.c_str(), step, d->frm_lock, lock, d->frm_hypothesis, hyp, d->out_valid,
                  out_valid, d->pilot_lane_x, d->pilot_lane_y, lane_x, lane_y);
    }
    step++;
  }
  // Independent check of the expected sequence against the transmitted symbols
  int truth_errors = 0, truth_slips = 0, allowed_slips = 0, truth_blocks = 0;
  const auto truth = read_lines("frm_" + name + ".truth");
  if (truth.empty() || std::sscanf(truth[0].c_str(), "%d %d %d %d", &truth_errors, &truth_slips,
                                   &allowed_slips, &truth_blocks) != 4) {
    truth_errors = 1;
  }
  const bool truth_ok = truth_errors == 0 && truth_slips <= allowed_slips && truth_blocks >= 63;
  if (!truth_ok) {
    std::printf("%s: transmitted data check: %d wrong blocks, %d slips (%d allowed), %d blocks\n",
                name.c_str(), truth_errors, truth_slips, allowed_slips, truth_blocks);
  }
  const bool ok = (errors == 0) && blocks > 0 && truth_ok;
  std::printf("%-22s %s  steps %zu locked %d blocks %d slips %d errors %d\n", name.c_str(),
              ok ? "PASS" : "FAIL", step, locked_steps, blocks, slips, errors);
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  int ns = 8;
  const char* arg = ctx->commandArgsPlusMatch("ns=");
  if (arg && *arg) ns = std::atoi(arg + 4);
  std::string only;
  const char* test = ctx->commandArgsPlusMatch("test=");
  if (test && *test) only = std::string(test + 6);
  Bench b{new Vtg_frm{ctx}, ctx};
  const auto names = read_lines("frm_cases.txt");
  for (const auto& name : names) {
    if (!only.empty() && name.find(only) == std::string::npos) continue;
    if (run_case(b, name, ns / 2)) {
      ++score.passed;
    } else {
      ++score.failed;
    }
  }
  b.dut->final();
  delete b.dut;
  delete ctx;
  return unit::summary("tg_frm");
}
