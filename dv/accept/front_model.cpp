// Front of the bit-true model on an acceptance run folder, with the commands of a cold start
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tg_model_chain.h"
#include "run_folder.h"

using namespace tgm;

namespace {

constexpr double kSymbolRate = 64 * 533.333333e6;
constexpr long kRestartCycles = 256;
constexpr int kCoefficientStart = 10;

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: front_model RUN_FOLDER [OFFSET_HZ]\n");
    return 2;
  }
  const std::string folder = argv[1];
  const double offset_hz = argc > 2 ? std::atof(argv[2]) : 0.0;
  auto summary = read_pairs(folder + "/stimulus.txt");
  if (!summary.count("ns")) {
    std::fprintf(stderr, "front_model: no stimulus in %s\n", folder.c_str());
    return 1;
  }
  const int ns = std::atoi(summary["ns"].c_str());

  std::ifstream file(folder + "/stimulus.bin", std::ios::binary | std::ios::ate);
  const size_t size = file.tellg();
  file.seekg(0);
  std::vector<uint8_t> stimulus(size);
  file.read(reinterpret_cast<char*>(stimulus.data()), size);
  const size_t row = 1 + 4 * ns;
  const long cycles = static_cast<long>(size / row);

  std::vector<uint32_t> coefficients;
  std::ifstream coefficient_file(folder + "/cd_coef.txt");
  int real, imag;
  while (coefficient_file >> real >> imag)
    coefficients.push_back((static_cast<uint32_t>(imag & 0x3FFF) << 14) | static_cast<uint32_t>(real & 0x3FFF));

  // Register reset values
  FrontModel front(ns);
  FrontCycleInput in;
  in.ingress.dc_shift = 10;
  in.ingress.gsop_en = true;
  in.ingress.gsop_period = 4;
  in.ingress.los_threshold = 0x1000;
  in.ingress.los_window = 16;
  in.cdc.spec_lo = ns / 2;
  in.cdc.spec_hi = 3 * ns;
  in.tr.config.kp_shift = 6;
  in.tr.config.ki_shift = 3 + static_cast<int>(std::floor(std::log2(ns / 8.0) / 2));
  in.tr.config.centroid_weight = 16;
  in.tr.config.lock_on = 0x8000;
  in.tr.config.lock_off = 0x4000;

  // A settled pre-rotator word for the given offset, so that the offset never reaches tg_cdc
  in.coarse_word = static_cast<int32_t>(std::lround(offset_hz / kSymbolRate * 16777216.0));

  bool lock = false;
  bool settled = false;
  long rises = 0;
  long locked_cycles = 0;
  for (long cycle = 0; cycle < cycles; ++cycle) {
    const uint8_t* record = &stimulus[cycle * row];
    in.adc_valid = record[0] != 0;
    for (int lane = 0; lane < 4; ++lane) {
      in.adc.lane[lane].resize(ns);
      for (int s = 0; s < ns; ++s) in.adc.lane[lane][s] = static_cast<int8_t>(record[1 + lane * ns + s]);
    }

    // Coefficients into the inactive bank, then the swap
    long word = cycle - kCoefficientStart;
    in.cdc.coef_write = word >= 0 && word < static_cast<long>(coefficients.size());
    in.cdc.coef_addr = in.cdc.coef_write ? static_cast<int>(word) : 0;
    in.cdc.coef_data = in.cdc.coef_write ? coefficients[word] : 0;
    in.cdc.swap_req = word == static_cast<long>(coefficients.size()) + 2;
    in.tr.restart = cycle < kRestartCycles;

    FrontCycleOutput out = front.cycle(in);
    if (out.ingress.gsop_settled != settled) {
      settled = out.ingress.gsop_settled;
      std::printf("cycle %ld: gsop_settled %d\n", cycle, settled);
    }
    if (out.tr.lock != lock) {
      lock = out.tr.lock;
      rises += lock;
      if (rises <= 10) std::printf("cycle %ld: tr_lock %d, frequency word %d\n", cycle, lock, out.tr.freq);
    }
    locked_cycles += lock;
  }
  std::printf("front model: %ld cycles, tr_lock rose %ld times and was high in %ld cycles\n", cycles, rises,
              locked_cycles);
  return 0;
}
