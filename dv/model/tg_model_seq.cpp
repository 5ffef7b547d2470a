// Acquisition and recovery sequencer
#include "tg_model_seq.h"

#include <algorithm>

namespace tgm {

namespace {

const char* const kNames[kSeqStates] = {"IDLE",  "COLD", "SETTLE", "TIMING",   "EQUALIZE", "SOURCE",    "COARSE", "FINE",
                                        "PHASE", "HUNT", "TRACK",  "HOLDOVER", "LOS_HOLD", "Y_RESTART", "REHUNT"};

constexpr long kCommandCycles = 64;
constexpr int kDwellCycles = 192;  // tr_lock cycles before TIMING passes
constexpr long kUnit = 64;  // timeout unit in cycles

bool between(int state, int first, int last) { return state >= first && state <= last; }

}  // namespace

const char* seq_state_name(int state) { return state >= 0 && state < kSeqStates ? kNames[state] : "?"; }

SeqConfig seq_reset_config() {
  SeqConfig config;
  config.timeouts = {1, 1, 256, 256, 512, 32, 64, 256, 64, 64, 256, 32, 1024, 256, 64};
  return config;
}

void SeqModel::reset() { *this = SeqModel(); }

long SeqModel::limit(const SeqConfig& config, int state) {
  return kUnit * std::max(config.timeouts[state], 1);
}

SeqCommands SeqModel::commands() const {
  SeqCommands c;
  const int s = state_;
  // The adaptive units stay in restart through SETTLE, so that they start on the GSOP level
  const bool restart = s == kSeqIdle || s == kSeqCold || s == kSeqSettle;
  const bool first_cycles = timer_ < kCommandCycles;
  c.tr_restart = restart;
  c.mimo_taps_reset = restart;
  c.cpr_restart = restart;
  c.src_restart = restart || (s == kSeqYRestart && first_cycles);
  c.mimo_y_restart = s == kSeqYRestart && first_cycles;
  c.tr_freewheel = s == kSeqLosHold;
  c.mimo_hold = s == kSeqTiming || s == kSeqRehunt || s == kSeqHoldover || s == kSeqLosHold;
  c.mimo_center_en = s == kSeqEqualize && !warm_;
  c.mimo_mucma_en = c.mimo_center_en || (s == kSeqYRestart && escalated_);
  c.foe_coarse_run = !restart && !(s == kSeqCoarse && coarse_fallback_ && first_cycles);
  c.foe_fine_en = fine_on_;
  c.foe_freq_hold = s == kSeqHoldover || s == kSeqLosHold ||
                    (warm_ && (s == kSeqTiming || s == kSeqEqualize || s == kSeqSource));
  c.frm_hunt_en = s == kSeqHunt || s == kSeqTrack || s == kSeqRehunt || (warm_ && !restart);
  c.conj = conj_;
  c.swap = false;
  return c;
}

bool SeqModel::out_enable(const SeqLocks& l) const {
  return state_ == kSeqTrack && !l.los && l.tr_lock && l.mimo_lock && l.src_ok && l.fine_lock && l.cpr_lock &&
         l.frm_lock;
}

// The first lost lock of the stages before the current state, in priority order
int SeqModel::fallback(const SeqLocks& l, bool& found) const {
  const int s = state_;
  const bool rehunt = s == kSeqRehunt;
  found = true;
  if (l.los && (between(s, kSeqTiming, kSeqTrack) || rehunt || s == kSeqYRestart || s == kSeqHoldover))
    return kSeqLosHold;
  if (!l.tr_lock && (between(s, kSeqEqualize, kSeqTrack) || rehunt || s == kSeqYRestart)) return kSeqHoldover;
  if (!l.mimo_lock && (between(s, kSeqSource, kSeqTrack) || rehunt)) return kSeqCold;
  // SOURCE waits out its time, so a fall of src_ok there is taken in the state after it
  if (!l.src_ok && (between(s, kSeqCoarse, kSeqTrack) || rehunt)) return kSeqYRestart;
  if (l.disagree && (between(s, kSeqFine, kSeqTrack) || rehunt)) return kSeqCoarse;
  if (!l.fine_lock && (between(s, kSeqPhase, kSeqTrack) || rehunt)) return kSeqCoarse;
  if (!l.cpr_lock && (s == kSeqHunt || s == kSeqTrack || rehunt)) return kSeqPhase;
  if (!l.frm_lock && s == kSeqTrack) return kSeqRehunt;
  found = false;
  return s;
}

void SeqModel::enter(int next, bool by_timeout, bool by_fallback, int previous, bool move) {
  state_change_ = true;
  timeout_ = by_timeout && next == kSeqCold;
  timer_ = 0;
  if (next == kSeqCold || next == kSeqIdle) {
    counts_.fill(0);
    warm_ = false;
    fine_on_ = false;
  }
  // A cold start keeps the conjugation if the equalizer held its lock through SOURCE, and a
  // frame found conjugated moves it to ingress
  if (next == kSeqCold) {
    ++cold_entries_;
    if (previous != kSeqIdle && previous != kSeqCold && (move || !equalized_)) conj_ = !conj_;
    equalized_ = false;
  }
  if (move) conj_moved_ = true;
  if (next == kSeqIdle) {
    conj_ = false;
    conj_moved_ = false;
    equalized_ = false;
  }
  if (next == kSeqCoarse || next == kSeqFine) equalized_ = true;
  if (next == kSeqCoarse) fine_on_ = false;
  if (next == kSeqFine) fine_on_ = true;
  if (next == kSeqTrack) warm_ = true;
  coarse_fallback_ = next == kSeqCoarse && by_fallback;
  if (next != kSeqYRestart) escalated_ = false;
  state_ = next;
}

void SeqModel::clock(const SeqLocks& l, const SeqConfig& config) {
  state_change_ = false;
  timeout_ = false;
  const int s = state_;
  const int dwell = dwell_;
  dwell_ = s == kSeqTiming && l.tr_lock ? std::min(dwell_ + 1, kDwellCycles) : 0;

  if (!config.enable) {
    if (s != kSeqIdle) enter(kSeqIdle, false, false, s);
    else ++timer_;
    return;
  }

  // Lock losses first
  bool lost = false;
  int next = fallback(l, lost);
  if (lost) {
    Row row = kRowFrame;
    switch (next) {
      case kSeqLosHold: row = kRowLos; break;
      case kSeqHoldover: row = kRowTiming; break;
      case kSeqYRestart: row = kRowSource; break;
      case kSeqCoarse:
      case kSeqPhase: row = kRowCarrier; break;
      case kSeqRehunt: row = kRowFrame; break;
      default: break;
    }
    bool escalate = false;
    if (next != kSeqCold) {
      const int count = counts_[row];
      const int allowed = config.fallback_limit + (row == kRowSource ? 1 : 0);
      if (count >= allowed) {
        next = kSeqCold;
      } else {
        counts_[row] = count + 1;
        escalate = row == kRowSource && count >= config.fallback_limit;
      }
    }
    enter(next, false, true, s);
    escalated_ = next == kSeqYRestart && escalate;
    return;
  }

  // Progress
  // A field changed while its state runs takes effect at the next unit boundary
  const long length = limit(config, s);
  const bool expired = (timer_ + 1) % kUnit == 0 && timer_ + 1 >= length;
  const SeqCommands c = commands();
  int forward = s;
  switch (s) {
    case kSeqIdle: forward = kSeqCold; break;
    case kSeqCold: forward = expired ? kSeqSettle : s; break;
    case kSeqSettle: forward = l.gsop_settled && !l.los ? kSeqTiming : s; break;
    case kSeqTiming: forward = l.tr_lock && dwell >= kDwellCycles ? kSeqEqualize : s; break;
    case kSeqEqualize: forward = l.mimo_lock ? kSeqSource : s; break;
    case kSeqSource: forward = expired ? (warm_ ? kSeqFine : kSeqCoarse) : s; break;
    case kSeqCoarse: forward = l.coarse_done && c.foe_coarse_run ? kSeqFine : s; break;
    case kSeqFine: forward = l.fine_lock ? kSeqPhase : s; break;
    case kSeqPhase: forward = l.cpr_lock ? kSeqHunt : s; break;
    case kSeqHunt:
    case kSeqRehunt:
      if (l.frm_lock && l.frm_conj && !conj_moved_) {
        enter(kSeqCold, false, false, s, true);
        return;
      }
      forward = l.frm_lock ? kSeqTrack : s;
      break;
    case kSeqHoldover: forward = l.tr_lock ? kSeqEqualize : s; break;
    case kSeqLosHold: forward = !l.los ? kSeqTiming : s; break;
    case kSeqYRestart: forward = timer_ >= kCommandCycles && l.mimo_lock ? kSeqSource : s; break;
    default: break;
  }
  if (forward == kSeqTrack && !l.frm_conj) conj_moved_ = false;
  if (forward != s) {
    enter(forward, false, false, s);
    return;
  }

  // Time
  if (s == kSeqTrack) {
    if (expired) counts_.fill(0);
    ++timer_;
    return;
  }
  if (expired && s != kSeqIdle && s != kSeqSource) {
    enter(kSeqCold, true, false, s);
    return;
  }
  ++timer_;
}

}  // namespace tgm
