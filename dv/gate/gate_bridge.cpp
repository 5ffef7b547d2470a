// The top-level C++ testbench on the netlist in the event-driven simulator. The testbench runs
// inside the imported task gate_run, and each of its eval() calls steps tb_gate_clean through the
// exported task gate_eval, so the bench needs no thread of its own.
#include <chrono>
#include <string>
#include <vector>

#include "svdpi.h"

#define main gate_bench_main
#include "tb_top.cpp"
#undef main

extern "C" int gate_eval(svBit clk, svBit rst_n, svBit s_adc_valid, const svBitVecVal* s_adc_xi_data,
                         const svBitVecVal* s_adc_xq_data, const svBitVecVal* s_adc_yi_data,
                         const svBitVecVal* s_adc_yq_data, svBit m_axis_tready, svBit s_apb_psel,
                         svBit s_apb_penable, svBit s_apb_pwrite, const svBitVecVal* s_apb_paddr,
                         const svBitVecVal* s_apb_pwdata, const svBitVecVal* s_apb_pstrb,
                         const svBitVecVal* s_apb_pprot);

namespace {

struct Bridge {
  Vtg_top* top = nullptr;
  bool released = false;
  uint64_t unknown_controls = 0;
  uint64_t unknown_data = 0;
  uint64_t cycles = 0;
  bool last_clk = false;
  std::chrono::steady_clock::time_point start;
};

Bridge bridge;

template <typename T>
void to_words(const T& port, svBitVecVal* words, int width) {
  uint64_t value = static_cast<uint64_t>(port);
  for (int w = 0; w < (width + 31) / 32; w++) words[w] = static_cast<uint32_t>(value >> (32 * w));
}

template <std::size_t Words>
void to_words(const VlWide<Words>& port, svBitVecVal* words, int width) {
  for (int w = 0; w < (width + 31) / 32; w++) words[w] = port[w];
}

template <typename T>
void from_words(T& port, const svBitVecVal* words, int width) {
  uint64_t value = 0;
  for (int w = 0; w < (width + 31) / 32; w++) value |= static_cast<uint64_t>(words[w]) << (32 * w);
  port = static_cast<T>(value);
}

template <std::size_t Words>
void from_words(VlWide<Words>& port, const svBitVecVal* words, int width) {
  for (int w = 0; w < (width + 31) / 32; w++) port[w] = words[w];
}

constexpr int kAdcWords = (Vtg_top::kAdcWidth + 31) / 32;

}  // namespace

// One step of the netlist with the testbench's inputs, whose outputs come back through gate_sample
void Vtg_top::eval() {
  bridge.top = this;
  svBitVecVal xi[kAdcWords], xq[kAdcWords], yi[kAdcWords], yq[kAdcWords];
  svBitVecVal paddr, pwdata, pstrb, pprot;
  to_words(s_adc_xi_data, xi, kAdcWidth);
  to_words(s_adc_xq_data, xq, kAdcWidth);
  to_words(s_adc_yi_data, yi, kAdcWidth);
  to_words(s_adc_yq_data, yq, kAdcWidth);
  to_words(s_apb_paddr, &paddr, 16);
  to_words(s_apb_pwdata, &pwdata, 32);
  to_words(s_apb_pstrb, &pstrb, 4);
  to_words(s_apb_pprot, &pprot, 3);
  if (rst_n) bridge.released = true;

  // Progress every 1,000 cycles, so that the rate of each phase of the case can be read
  if (clk && !bridge.last_clk && ++bridge.cycles % 1000 == 0) {
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - bridge.start).count();
    printf("gate: cycle %lu after %.0f s\n", static_cast<unsigned long>(bridge.cycles), seconds);
    fflush(stdout);
  }
  bridge.last_clk = clk;

  gate_eval(clk, rst_n, s_adc_valid, xi, xq, yi, yq, m_axis_tready, s_apb_psel, s_apb_penable, s_apb_pwrite,
            &paddr, &pwdata, &pstrb, &pprot);
}

// Runs the testbench with the plusargs that it reads, and gives its exit status, failed as well
// where an output was unknown after the first reset
extern "C" int gate_run(const char* args, int* status) {
  std::string text(args);
  std::vector<std::string> words = {"tb_gate_clean"};
  size_t start = 0;
  while (start < text.size()) {
    size_t end = text.find(' ', start);
    if (end == std::string::npos) end = text.size();
    if (end > start) words.push_back(text.substr(start, end - start));
    start = end + 1;
  }
  std::vector<char*> argv;
  for (auto& word : words) argv.push_back(&word[0]);
  argv.push_back(nullptr);

  bridge.start = std::chrono::steady_clock::now();
  int bench_status = gate_bench_main(static_cast<int>(argv.size()) - 1, argv.data());
  printf("gate: %lu steps with an unknown control output, %lu with an unknown presented beat\n",
         static_cast<unsigned long>(bridge.unknown_controls), static_cast<unsigned long>(bridge.unknown_data));
  fflush(stdout);
  if (bridge.unknown_controls || bridge.unknown_data) bench_status = bench_status ? bench_status : 1;
  *status = bench_status;
  return 0;
}

// Outputs after the step, with counts of unknown control outputs and of unknown presented beats
extern "C" void gate_sample(svBit m_axis_tvalid, const svBitVecVal* m_axis_tdata, const svBitVecVal* m_axis_tkeep,
                            svBit m_axis_tlast, svBit m_axis_tuser, const svBitVecVal* s_apb_prdata,
                            svBit s_apb_pready, svBit s_apb_pslverr, svBit irq, int unknown_controls,
                            int unknown_data) {
  Vtg_top* top = bridge.top;
  top->m_axis_tvalid = m_axis_tvalid;
  from_words(top->m_axis_tdata, m_axis_tdata, Vtg_top::kDataWidth);
  from_words(top->m_axis_tkeep, m_axis_tkeep, Vtg_top::kKeepWidth);
  top->m_axis_tlast = m_axis_tlast;
  top->m_axis_tuser = m_axis_tuser;
  from_words(top->s_apb_prdata, s_apb_prdata, 32);
  top->s_apb_pready = s_apb_pready;
  top->s_apb_pslverr = s_apb_pslverr;
  top->irq = irq;
  if (bridge.released) {
    bridge.unknown_controls += unknown_controls != 0;
    bridge.unknown_data += unknown_data != 0;
  }
}
