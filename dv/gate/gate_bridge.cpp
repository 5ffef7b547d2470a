// The top-level C++ testbench on the netlist in the event-driven simulator. The testbench runs on
// a thread of its own, and each of its eval() calls is answered by one step of tb_gate_clean.
#include <chrono>
#include <condition_variable>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "svdpi.h"

#define main gate_bench_main
#include "tb_top.cpp"
#undef main

namespace {

struct Handoff {
  std::mutex mutex;
  std::condition_variable changed;
  bool simulator_turn = false;
  bool bench_done = false;
  int bench_status = 0;
  Vtg_top* top = nullptr;
  std::thread bench;
  std::vector<std::string> args;
  bool released = false;
  uint64_t unknown_controls = 0;
  uint64_t unknown_data = 0;
  uint64_t cycles = 0;
  bool last_clk = false;
  std::chrono::steady_clock::time_point start;
};

Handoff handoff;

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

}  // namespace

void Vtg_top::eval() {
  std::unique_lock<std::mutex> lock(handoff.mutex);
  handoff.top = this;
  handoff.simulator_turn = true;
  handoff.changed.notify_all();
  handoff.changed.wait(lock, [] { return !handoff.simulator_turn; });
}

// Starts the testbench with the plusargs that it reads
extern "C" void gate_start(const char* args) {
  std::string text(args);
  handoff.start = std::chrono::steady_clock::now();
  handoff.args = {"tb_gate_clean"};
  size_t start = 0;
  while (start < text.size()) {
    size_t end = text.find(' ', start);
    if (end == std::string::npos) end = text.size();
    if (end > start) handoff.args.push_back(text.substr(start, end - start));
    start = end + 1;
  }
  handoff.bench = std::thread([] {
    std::vector<char*> argv;
    for (auto& arg : handoff.args) argv.push_back(&arg[0]);
    argv.push_back(nullptr);
    int status = gate_bench_main(static_cast<int>(argv.size()) - 1, argv.data());
    fflush(stdout);
    std::lock_guard<std::mutex> lock(handoff.mutex);
    handoff.bench_status = status;
    handoff.bench_done = true;
    handoff.simulator_turn = true;
    handoff.changed.notify_all();
  });
}

// Waits for the next eval() and gives its inputs, or returns 0 once the testbench has ended
extern "C" int gate_next(svBit* clk, svBit* rst_n, svBit* s_adc_valid, svBitVecVal* s_adc_xi_data,
                         svBitVecVal* s_adc_xq_data, svBitVecVal* s_adc_yi_data, svBitVecVal* s_adc_yq_data,
                         svBit* m_axis_tready, svBit* s_apb_psel, svBit* s_apb_penable, svBit* s_apb_pwrite,
                         svBitVecVal* s_apb_paddr, svBitVecVal* s_apb_pwdata, svBitVecVal* s_apb_pstrb,
                         svBitVecVal* s_apb_pprot) {
  std::unique_lock<std::mutex> lock(handoff.mutex);
  handoff.changed.wait(lock, [] { return handoff.simulator_turn; });
  if (handoff.bench_done) return 0;
  Vtg_top* top = handoff.top;
  *clk = top->clk;
  *rst_n = top->rst_n;
  *s_adc_valid = top->s_adc_valid;
  to_words(top->s_adc_xi_data, s_adc_xi_data, Vtg_top::kAdcWidth);
  to_words(top->s_adc_xq_data, s_adc_xq_data, Vtg_top::kAdcWidth);
  to_words(top->s_adc_yi_data, s_adc_yi_data, Vtg_top::kAdcWidth);
  to_words(top->s_adc_yq_data, s_adc_yq_data, Vtg_top::kAdcWidth);
  *m_axis_tready = top->m_axis_tready;
  *s_apb_psel = top->s_apb_psel;
  *s_apb_penable = top->s_apb_penable;
  *s_apb_pwrite = top->s_apb_pwrite;
  to_words(top->s_apb_paddr, s_apb_paddr, 16);
  to_words(top->s_apb_pwdata, s_apb_pwdata, 32);
  to_words(top->s_apb_pstrb, s_apb_pstrb, 4);
  to_words(top->s_apb_pprot, s_apb_pprot, 3);
  if (top->rst_n) handoff.released = true;

  // Progress every 1,000 cycles, so that the rate of each phase of the case can be read
  if (*clk && !handoff.last_clk && ++handoff.cycles % 1000 == 0) {
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - handoff.start).count();
    printf("gate: cycle %lu after %.0f s\n", static_cast<unsigned long>(handoff.cycles), seconds);
    fflush(stdout);
  }
  handoff.last_clk = *clk;
  return 1;
}

// Outputs after the step, with counts of unknown control outputs and of unknown presented beats
extern "C" void gate_sample(svBit m_axis_tvalid, const svBitVecVal* m_axis_tdata, const svBitVecVal* m_axis_tkeep,
                            svBit m_axis_tlast, svBit m_axis_tuser, const svBitVecVal* s_apb_prdata,
                            svBit s_apb_pready, svBit s_apb_pslverr, svBit irq, int unknown_controls,
                            int unknown_data) {
  std::lock_guard<std::mutex> lock(handoff.mutex);
  Vtg_top* top = handoff.top;
  top->m_axis_tvalid = m_axis_tvalid;
  from_words(top->m_axis_tdata, m_axis_tdata, Vtg_top::kDataWidth);
  from_words(top->m_axis_tkeep, m_axis_tkeep, Vtg_top::kKeepWidth);
  top->m_axis_tlast = m_axis_tlast;
  top->m_axis_tuser = m_axis_tuser;
  from_words(top->s_apb_prdata, s_apb_prdata, 32);
  top->s_apb_pready = s_apb_pready;
  top->s_apb_pslverr = s_apb_pslverr;
  top->irq = irq;
  if (handoff.released) {
    handoff.unknown_controls += unknown_controls != 0;
    handoff.unknown_data += unknown_data != 0;
  }
  handoff.simulator_turn = false;
  handoff.changed.notify_all();
}

// The testbench's exit status, failed as well where an output was unknown after the first reset
extern "C" int gate_status() {
  if (handoff.bench.joinable()) handoff.bench.join();
  printf("gate: %lu steps with an unknown control output, %lu with an unknown presented beat\n",
         static_cast<unsigned long>(handoff.unknown_controls), static_cast<unsigned long>(handoff.unknown_data));
  fflush(stdout);
  if (handoff.unknown_controls || handoff.unknown_data) return handoff.bench_status ? handoff.bench_status : 1;
  return handoff.bench_status;
}
