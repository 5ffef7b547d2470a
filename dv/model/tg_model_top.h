// Whole block: register file, sequencer and every unit, one clock cycle at a time
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tg_model_chain.h"
#include "tg_model_seq.h"
#include "tg_model_srcmon.h"

namespace tgm {

// Configuration registers as tg_csr holds them, shadow and active copies
class RegisterModel {
 public:
  explicit RegisterModel(int ns);

  // A write accepted at the end of this cycle; returns false when tg_csr refuses it
  bool write(uint16_t address, uint32_t data, unsigned strobe, bool swap_pending);

  uint32_t active(uint16_t address) const;
  bool enable() const { return (ctrl_ & 1) != 0; }
  bool soft_reset() const { return (ctrl_ & 2) != 0; }

  // One-cycle requests raised by the latest write, for the next cycle
  bool take_swap_request();
  bool take_coefficient(int& index, uint32_t& data);

  IngressConfig ingress(bool seq_conj, bool seq_swap) const;
  TrConfig tr() const;
  MimoConfig mimo() const;
  SrcmonConfig srcmon() const;
  FoeConfig foe() const;
  CprConfig cpr() const;
  FrmConfig frm() const;
  DemapConfig demap() const;
  SeqConfig seq() const;
  int spec_lo() const;
  int spec_hi() const;

 private:
  int ns_;
  uint32_t ctrl_ = 0;
  std::map<uint16_t, uint32_t> shadow_;
  std::map<uint16_t, uint32_t> active_;
  bool swap_request_ = false;
  bool parity_invert_ = false;
  bool coefficient_ = false;
  int coefficient_index_ = 0;
  uint32_t coefficient_data_ = 0;

  uint32_t field(uint16_t address, int lo, int width) const { return (active(address) >> lo) & ((1u << width) - 1); }
};

struct TopBeat {
  long cycle = 0;  // cycle in which the beat transfers
  DemapBeat beat;
  bool tuser = false;
};

// A valid vector between two units, as presented in a cycle
struct TopVector {
  long cycle = 0;
  Vector x;
  Vector y;
  bool suspect = false;
};

struct TopTrace {
  std::vector<TopVector> mimo;
  std::vector<TopVector> foe;
  std::vector<TopVector> cpr;
  std::vector<std::pair<long, int>> states;  // cycle of entry, state
};

// The block after the datapath reset ends. Every unit takes what the unit before it showed after
// the previous edge, and tg_seq sees the same values, as the registered ports do in the design.
class TopModel {
 public:
  explicit TopModel(int ns);

  // One cycle with its ADC vector, m_axis_tready and rst_n
  void cycle(long number, bool adc_valid, const AdcVector& adc, bool tready = true, bool rst_n = true);

  // A register write that completes in the cycle just run; false when tg_csr refuses it
  bool write(uint16_t address, uint32_t data, unsigned strobe) {
    return registers_.write(address, data, strobe, front_out_.cdc.swap_pending || swap_requested_);
  }

  RegisterModel& registers() { return registers_; }
  const std::vector<TopBeat>& beats() const { return beats_; }
  const TopTrace& trace() const { return trace_; }
  const SeqModel& seq() const { return seq_; }
  const MimoModel& mimo() const { return mimo_; }
  bool unsupported() const { return !unsupported_.empty(); }
  const std::string& unsupported_reason() const { return unsupported_; }

  // Vectors of tg_mimo, tg_foe and tg_cpr in the trace; the sequencer path is always kept
  bool keep_trace = false;

 private:
  int ns_;
  int nsym_;
  RegisterModel registers_;
  SeqModel seq_;
  FrontModel front_;
  MimoModel mimo_;
  SrcmonModel srcmon_;
  FoeModel foe_;
  std::unique_ptr<CprModel> cpr_;
  std::unique_ptr<FrmModel> frm_;
  std::unique_ptr<DemapModel> demap_;
  CprConfig cpr_config_;
  FrmConfig frm_config_;
  DemapConfig demap_config_;

  // Outputs shown after the previous edge
  FrontCycleOutput front_out_;
  bool mimo_valid_ = false;
  MimoOutput mimo_out_;
  bool mimo_pending_ = false;  // a block leaves after the next edge
  MimoOutput mimo_next_;
  bool mimo_lock_ = false;
  int mimo_centroid_ = 0;
  bool srcmon_adv_ = false;   // tg_mimo took a vector in the previous cycle
  bool srcmon_restart_ = false;
  SrcmonState srcmon_state_;
  FoeCycleOutput foe_out_;
  bool foe_out_real_ = false;
  bool cpr_valid_ = false;
  CprOutput cpr_out_;
  bool frm_valid_ = false;
  FrmOutput frm_out_;
  bool frm_lock_ = false;
  bool frm_conj_ = false;
  int pilot_lane_x_ = 0;
  int pilot_lane_y_ = 0;
  DemapCycleOutput demap_out_;
  bool presented_ = false;  // the beat on the port was there in the previous cycle
  bool datapath_reset_ = true;  // rst_n low or SOFT_RST, registered once
  bool port_tuser_ = false;
  bool swap_requested_ = false;

  std::vector<TopBeat> beats_;
  TopTrace trace_;
  // Whether each vector into tg_foe and tg_cpr came from real data, for the trace
  std::vector<bool> foe_real_;
  std::vector<bool> cpr_real_;
  std::string unsupported_;

  SeqLocks locks() const;
  void check_config(const SeqCommands& commands);
  void reset_datapath(bool hard, bool tready);
};

}  // namespace tgm
