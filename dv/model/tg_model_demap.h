// Demapper: LLRs, beat packing, output FIFO with superframe rules, bit errors and monitor
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "tg_model.h"

namespace tgm {

constexpr int kLevelA = 512;
constexpr int kLevelSmall = 229;

// Metrics and LLR of one component pair
int demap_metric(Mode mode, int bit, const Sample& s);
int demap_llr(int metric, int scale);

// log2 with 8 fractional bits, and the dB difference of two log2 values
int log2_fixed(uint64_t x);
int db_fixed(uint64_t numerator, uint64_t denominator);

struct DemapConfig {
  Mode mode = Mode::qpsk;
  int llr_scale = 32;
  int mon_win_log2 = 4;
};

struct DemapBlock {
  bool suspect = false;
  bool header = false;
  bool last = false;
  Vector x;
  Vector y;
  std::vector<int> x_ref;
  std::vector<int> y_ref;
};

struct DemapCycleInput {
  bool valid = false;
  DemapBlock block;
  bool lock_down = false;
  bool out_enable = true;
  bool tready = true;
  bool soft_rst = false;
};

struct DemapBeat {
  Bits tdata;
  Bits tkeep;
  bool tlast = false;
  bool suspect = false;
};

struct DemapMonitor {
  int snr_db = 0;
  int q_db = 0;
  int evm = 0;
};

// Outputs as seen in the cycle after the edge
struct DemapCycleOutput {
  bool tvalid = false;
  DemapBeat beat;
  bool tuser = false;
  bool drop = false;
  int pilot_bit_errors = 0;
  int header_bit_errors = 0;
  bool mon_valid = false;
  DemapMonitor monitor;
};

class DemapModel {
 public:
  DemapModel(int ns, const DemapConfig& config);

  DemapCycleOutput cycle(const DemapCycleInput& in);

  // Beat for a data block, as written into the FIFO
  DemapBeat pack(const DemapBlock& block) const;

  // A new configuration, taken while no block is in the pipeline or the FIFO and no beat waits
  bool idle() const;
  void set_config(const DemapConfig& config) { config_ = config; }

  long drops() const { return drops_; }
  long closes() const { return closes_; }
  int fifo_level() const { return static_cast<int>(fifo_.size()); }

 private:
  enum class State { wait, run, drop };

  struct Entry {
    DemapBeat beat;
  };

  struct Pending {
    bool valid = false;
    DemapBlock block;
  };

  struct MonitorEvent {
    long cycle;
    DemapMonitor value;
  };

  int nsym_;
  DemapConfig config_;
  long cycle_ = 0;

  std::deque<Pending> pipe_;
  std::deque<Entry> fifo_;
  State state_ = State::wait;
  bool written_ = false;
  bool port_valid_ = false;
  DemapBeat port_;
  bool port_tuser_ = false;
  bool lock_seen_ = false;
  bool last_port_tlast_ = true;
  bool reopen_close_ = false;

  // Bit errors of the block before, which reach the outputs in this cycle
  int pilot_errors_ = 0;
  int header_errors_ = 0;

  long window_blocks_ = 0;
  uint64_t sum_p_ = 0, sum_e_ = 0, sum_y_ = 0, sum_v_ = 0, sum_v2_ = 0;
  DemapMonitor monitor_;
  std::deque<MonitorEvent> monitor_events_;

  long drops_ = 0;
  long closes_ = 0;

  // Format change: the write side stays closed for kFlushCycles after the mode changes
  static constexpr int kFlushCycles = 2047;
  Mode mode_seen_;
  int flush_ = 0;

  void write_stage(const Pending& p, bool out_enable, bool& drop);
  void close_superframe();
  void accumulate(const DemapBlock& block);
  DemapMonitor finish_window() const;
};

}  // namespace tgm
