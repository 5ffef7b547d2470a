// Stand-in for the translated tg_top, whose ports the netlist simulation behind gate_bridge.cpp drives
#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

#ifndef GATE_NS
#define GATE_NS 8
#endif

// Port types as the translator picks them by width
template <int Width>
using GatePort = std::conditional_t<
    (Width <= 8), CData,
    std::conditional_t<(Width <= 16), SData,
                       std::conditional_t<(Width <= 32), IData,
                                          std::conditional_t<(Width <= 64), QData, VlWide<(Width + 31) / 32>>>>>;

class Vtg_top {
 public:
  static constexpr int kNs = GATE_NS;
  static constexpr int kAdcWidth = kNs * 8;
  static constexpr int kDataWidth = (kNs / 2 - 1) * 32;
  static constexpr int kKeepWidth = (kNs / 2 - 1) * 4;

  Vtg_top(VerilatedContext*, const char*) {}

  // Hands the inputs to the simulator and returns once the outputs have settled
  void eval();
  void final() {}

  CData clk = 0;
  CData rst_n = 0;
  CData s_adc_valid = 0;
  GatePort<kAdcWidth> s_adc_xi_data{};
  GatePort<kAdcWidth> s_adc_xq_data{};
  GatePort<kAdcWidth> s_adc_yi_data{};
  GatePort<kAdcWidth> s_adc_yq_data{};
  CData m_axis_tvalid = 0;
  CData m_axis_tready = 0;
  GatePort<kDataWidth> m_axis_tdata{};
  GatePort<kKeepWidth> m_axis_tkeep{};
  CData m_axis_tlast = 0;
  CData m_axis_tuser = 0;
  CData s_apb_psel = 0;
  CData s_apb_penable = 0;
  CData s_apb_pwrite = 0;
  SData s_apb_paddr = 0;
  IData s_apb_pwdata = 0;
  CData s_apb_pstrb = 0;
  CData s_apb_pprot = 0;
  IData s_apb_prdata = 0;
  CData s_apb_pready = 0;
  CData s_apb_pslverr = 0;
  CData irq = 0;
};
