// Acquisition and recovery sequencer
#pragma once

#include <array>
#include <cstdint>

namespace tgm {

enum SeqState {
  kSeqIdle = 0,
  kSeqCold = 1,
  kSeqSettle = 2,
  kSeqTiming = 3,
  kSeqEqualize = 4,
  kSeqSource = 5,
  kSeqCoarse = 6,
  kSeqFine = 7,
  kSeqPhase = 8,
  kSeqHunt = 9,
  kSeqTrack = 10,
  kSeqHoldover = 11,
  kSeqLosHold = 12,
  kSeqYRestart = 13,
  kSeqRehunt = 14,
  kSeqStates = 15
};

const char* seq_state_name(int state);

struct SeqConfig {
  bool enable = false;
  int fallback_limit = 3;
  std::array<int, kSeqStates> timeouts{};  // units of 64 cycles
};

SeqConfig seq_reset_config();

// Unit status as the sequencer sees it in one cycle
struct SeqLocks {
  bool los = false;
  bool gsop_settled = false;
  bool tr_lock = false;
  bool mimo_lock = false;
  bool src_ok = false;
  bool coarse_done = false;
  bool fine_lock = false;
  bool disagree = false;
  bool cpr_lock = false;
  bool frm_lock = false;
  bool frm_conj = false;  // the frame's conjugation, valid with frm_lock
};

// Levels decoded from the state register for the current cycle
struct SeqCommands {
  bool tr_restart = true;
  bool tr_freewheel = false;
  bool mimo_taps_reset = true;
  bool mimo_hold = false;
  bool mimo_center_en = false;
  bool mimo_y_restart = false;
  bool mimo_mucma_en = false;
  bool src_restart = true;
  bool cpr_restart = true;
  bool foe_coarse_run = false;
  bool foe_fine_en = false;
  bool foe_freq_hold = false;
  bool frm_hunt_en = false;
  bool conj = false;
  bool swap = false;
};

class SeqModel {
 public:
  // Commands of the current cycle, from the state register alone
  SeqCommands commands() const;

  // Output gating of the current cycle, combinational from the state and the locks
  bool out_enable(const SeqLocks& locks) const;

  // Clock edge at the end of the cycle
  void clock(const SeqLocks& locks, const SeqConfig& config);

  void reset();

  int state() const { return state_; }
  bool state_change() const { return state_change_; }
  bool timeout() const { return timeout_; }
  long cold_entries() const { return cold_entries_; }

 private:
  enum Row { kRowLos, kRowTiming, kRowSource, kRowCarrier, kRowFrame, kRows };

  int state_ = kSeqIdle;
  long timer_ = 0;
  int dwell_ = 0;  // cycles of tr_lock in TIMING, up to kDwellCycles
  bool warm_ = false;          // reached through fallbacks from TRACK since the last cold start
  bool fine_on_ = false;       // foe_fine_en from FINE until IDLE, COLD or COARSE
  bool coarse_fallback_ = false;
  bool escalated_ = false;     // Y_RESTART run with MUCMA on
  bool conj_ = false;
  bool conj_moved_ = false;  // conjugation moved by a frame lock and not yet confirmed
  bool equalized_ = false;   // equalizer lock held through SOURCE since the last cold start
  std::array<int, kRows> counts_{};
  bool state_change_ = false;
  bool timeout_ = false;
  long cold_entries_ = 0;

  static long limit(const SeqConfig& config, int state);
  int fallback(const SeqLocks& locks, bool& found) const;
  void enter(int next, bool by_timeout, bool by_fallback, int previous, bool move = false);
};

}  // namespace tgm
