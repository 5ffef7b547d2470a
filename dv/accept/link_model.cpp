// Bit-true model of the whole block alone on a run folder: a cold start from the register reset
// values, judged on the time to TRACK and on whether the link then holds it
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tg_model_top.h"
#include "run_folder.h"
#include "tg_regs.h"

using namespace tgm;

namespace {

constexpr long kResetCycles = 8;
constexpr long kSwapWait = 400;
constexpr int kReleaseMetric = 3840;

struct Write {
  long cycle;
  uint16_t address;
  uint32_t data;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr,
                 "usage: link_model RUN_FOLDER [+unit_coef] [+step=HEX] [+acquire=CYCLES] [+trace=CYCLES]\n");
    return 2;
  }
  const std::string folder = argv[1];
  bool unit_coef = false;
  bool step_write = false;
  uint32_t step_value = 0;
  long acquire_limit = 60000;
  long trace_every = 0;
  for (int a = 2; a < argc; ++a) {
    if (!std::strcmp(argv[a], "+unit_coef")) {
      unit_coef = true;
    } else if (!std::strncmp(argv[a], "+step=", 6)) {
      step_write = true;
      step_value = static_cast<uint32_t>(std::strtoul(argv[a] + 6, nullptr, 16));
    } else if (!std::strncmp(argv[a], "+acquire=", 9)) {
      acquire_limit = std::atol(argv[a] + 9);
    } else if (!std::strncmp(argv[a], "+trace=", 7)) {
      trace_every = std::atol(argv[a] + 7);
    } else {
      std::fprintf(stderr, "link_model: unknown argument %s\n", argv[a]);
      return 2;
    }
  }

  auto summary = read_pairs(folder + "/stimulus.txt");
  if (!summary.count("ns")) {
    std::fprintf(stderr, "link_model: no stimulus.txt in %s\n", folder.c_str());
    return 1;
  }
  const int ns = std::atoi(summary["ns"].c_str());
  const int mode = std::atoi(summary["mode"].c_str());
  std::ifstream file(folder + "/stimulus.bin", std::ios::binary | std::ios::ate);
  if (!file) {
    std::fprintf(stderr, "link_model: no stimulus.bin in %s\n", folder.c_str());
    return 1;
  }
  const size_t size = static_cast<size_t>(file.tellg());
  file.seekg(0);
  std::vector<uint8_t> stimulus(size);
  file.read(reinterpret_cast<char*>(stimulus.data()), static_cast<std::streamsize>(size));
  const size_t row = 1 + 4 * static_cast<size_t>(ns);
  const long cycles = static_cast<long>(size / row);

  // Coefficient words of the run, or unit coefficients
  std::vector<uint32_t> coefficients;
  if (unit_coef) {
    coefficients.assign(8 * ns, 4096u);
  } else {
    std::ifstream coefficient_file(folder + "/cd_coef.txt");
    int real, imag;
    while (coefficient_file >> real >> imag)
      coefficients.push_back((static_cast<uint32_t>(imag & 0x3FFF) << 14) | static_cast<uint32_t>(real & 0x3FFF));
    if (coefficients.size() != static_cast<size_t>(8 * ns)) {
      std::fprintf(stderr, "link_model: cd_coef.txt holds %zu words, not %d\n", coefficients.size(), 8 * ns);
      return 1;
    }
  }

  // The testbench's programming sequence, one write every two cycles
  std::vector<Write> writes;
  long at = kResetCycles + 8;
  writes.push_back({at, TG_MODE, static_cast<uint32_t>(mode)});
  if (step_write) writes.push_back({at += 2, TG_MIMO_STEP, step_value});
  writes.push_back({at += 2, TG_COMMIT, 1});
  for (int k = 0; k < 8 * ns; ++k) writes.push_back({at += 2, static_cast<uint16_t>(TG_COEF(k)), coefficients[k]});
  writes.push_back({at += 2, TG_CD_SWAP, 1});
  writes.push_back({at += kSwapWait, TG_CTRL, 1});
  const long enable_cycle = at;

  TopModel model(ns);
  AdcVector adc;
  for (int lane = 0; lane < 4; ++lane) adc.lane[lane].assign(ns, 0);
  size_t next_write = 0;
  long track = -1, cold_after_track = 0, lock_falls = 0, over_release = 0, track_blocks = 0;
  int peak_metric = 0, peak_block = 0, low_level = 255, low_level_all = 255;
  double metric_sum = 0;
  bool lock = false;
  int state = -1;
  std::string path;
  for (long cycle = 0; cycle < cycles; ++cycle) {
    const uint8_t* bytes = &stimulus[static_cast<size_t>(cycle) * row];
    const bool valid = bytes[0] != 0;
    for (int lane = 0; lane < 4; ++lane)
      for (int s = 0; s < ns; ++s) adc.lane[lane][s] = static_cast<int8_t>(bytes[1 + lane * ns + s]);
    model.cycle(cycle, valid, adc, true, cycle >= kResetCycles);
    if (model.unsupported()) {
      std::fprintf(stderr, "link_model: cycle %ld: %s\n", cycle, model.unsupported_reason().c_str());
      return 1;
    }
    for (; next_write < writes.size() && writes[next_write].cycle == cycle; ++next_write)
      model.write(writes[next_write].address, writes[next_write].data, 0xF);

    // Sequencer path and the equalizer in TRACK
    const MimoModel& mimo = model.mimo();
    if (model.seq().state() != state) {
      state = model.seq().state();
      if (path.size() < 2000) path += std::string(" ") + seq_state_name(state) + "@" + std::to_string(cycle);
      if (state == kSeqTrack && track < 0) track = cycle;
      if (state == kSeqCold && track >= 0) ++cold_after_track;
    }
    if (mimo.level_high() > 0) low_level_all = std::min(low_level_all, mimo.level_low());
    if (lock && !mimo.lock() && track >= 0) ++lock_falls;
    lock = mimo.lock();
    if (track >= 0 && valid) {
      ++track_blocks;
      peak_metric = std::max(peak_metric, mimo.metric());
      peak_block = std::max(peak_block, mimo.block_metric());
      over_release += mimo.block_metric() >= kReleaseMetric;
      metric_sum += mimo.metric();
      low_level = std::min(low_level, mimo.level_low());
    }
    if (trace_every > 0 && cycle % trace_every == 0)
      std::printf("cycle %ld state %s lock %d M %d m %d levels %d..%d\n", cycle, seq_state_name(state), lock,
                  mimo.metric(), mimo.block_metric(), mimo.level_low(), mimo.level_high());
  }

  const long acquire = track >= 0 ? track - enable_cycle : -1;
  std::printf("link_model: states%s\n", path.c_str());
  std::printf("link_model: %ld cycles, ENABLE at %ld, TRACK after %ld cycles, lowest step level %d\n", cycles,
              enable_cycle, acquire, low_level_all);
  if (track >= 0)
    std::printf("link_model: in TRACK M mean %.0f peak %d, block metric peak %d, %ld of %ld blocks at or above "
                "%d, lowest step level %d, %ld lock falls, %ld cold starts\n",
                metric_sum / std::max(1L, track_blocks), peak_metric, peak_block, over_release, track_blocks,
                kReleaseMetric, low_level, lock_falls, cold_after_track);
  const bool pass = track >= 0 && acquire <= acquire_limit && lock_falls == 0 && cold_after_track == 0 &&
                    model.seq().state() == kSeqTrack;
  std::printf("link_model: %s\n", pass ? "pass" : "FAIL");
  return pass ? 0 : 1;
}
