// tg_seq unit testbench: lock inputs driven directly, expected behaviour from the specification
#include "Vtg_seq.h"
#include "unit_bench.h"
#include "verilated.h"

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

namespace {

using namespace unit;

enum State {
  IDLE = 0,
  COLD,
  SETTLE,
  TIMING,
  EQUALIZE,
  SOURCE,
  COARSE,
  FINE,
  PHASE,
  HUNT,
  TRACK,
  HOLDOVER,
  LOS_HOLD,
  Y_RESTART,
  REHUNT,
  STATES
};

const char* kStateName[STATES] = {"IDLE",  "COLD", "SETTLE", "TIMING",   "EQUALIZE",
                                  "SOURCE", "COARSE", "FINE", "PHASE",   "HUNT",
                                  "TRACK", "HOLDOVER", "LOS_HOLD", "Y_RESTART", "REHUNT"};

constexpr int kUnit = 64;

VerilatedContext* context;
Vtg_seq* dut;
uint64_t cycle;

struct Locks {
  bool los = false;
  bool gsop = false;
  bool tr = false;
  bool mimo = false;
  bool src = true;
  bool coarse = false;
  bool fine = false;
  bool disagree = false;
  bool cpr = false;
  bool frm = false;
  bool frm_conj = false;
};

Locks locks;
int timeouts[STATES];
int fallback_limit = 3;

void apply() {
  dut->los = locks.los;
  dut->gsop_settled = locks.gsop;
  dut->tr_lock = locks.tr;
  dut->mimo_lock = locks.mimo;
  dut->src_ok = locks.src;
  dut->coarse_done = locks.coarse;
  dut->fine_lock = locks.fine;
  dut->disagree = locks.disagree;
  dut->cpr_lock = locks.cpr;
  dut->frm_lock = locks.frm;
  dut->frm_conj = locks.frm_conj;
  for (int word = 0; word < 8; ++word) dut->cfg_timeouts[word] = 0;
  for (int s = 0; s < STATES; ++s) {
    dut->cfg_timeouts[s / 2] |= static_cast<uint32_t>(timeouts[s] & 0xFFFF) << (16 * (s % 2));
  }
  dut->cfg_fallback_limit = fallback_limit;
  dut->eval();
}

bool trace = false;

void tick() {
  apply();
  int before = dut->state;
  dut->clk = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  ++cycle;
  apply();
  if (trace && dut->state != before) {
    printf("  %8llu %s -> %s\n", (unsigned long long)cycle, kStateName[before],
           kStateName[dut->state]);
  }
}

int state() { return dut->state; }

int limit_cycles(int s) { return (timeouts[s] == 0 ? 1 : timeouts[s]) * kUnit; }

void default_timeouts() {
  for (int s = 0; s < STATES; ++s) timeouts[s] = 8;
  timeouts[COLD] = 1;
  timeouts[TIMING] = 12;
  timeouts[SOURCE] = 2;
  timeouts[TRACK] = 16;
}

void reset() {
  locks = Locks();
  dut->cfg_enable = 0;
  dut->rst_n = 0;
  for (int i = 0; i < 4; ++i) tick();
  dut->rst_n = 1;
  tick();
}

// Ticks until the state is target, returning the cycles taken or -1
int wait_state(int target, int limit) {
  for (int n = 0; n < limit; ++n) {
    if (state() == target) return n;
    tick();
  }
  return state() == target ? limit : -1;
}

// Raises the lock each acquisition state waits for, stopping when target is reached
bool acquire_to(int target, int limit = 20000) {
  for (int n = 0; n < limit; ++n) {
    int s = state();
    if (s == target) return true;
    switch (s) {
      case SETTLE: locks.gsop = true; break;
      case TIMING: locks.tr = true; break;
      case EQUALIZE: locks.mimo = true; break;
      case COARSE: locks.coarse = dut->foe_coarse_run; break;
      case FINE: locks.fine = true; break;
      case PHASE: locks.cpr = true; break;
      case HUNT:
      case REHUNT: locks.frm = true; break;
      default: break;
    }
    tick();
  }
  return state() == target;
}

void start() {
  reset();
  dut->cfg_enable = 1;
  tick();
}

bool all_locked() {
  return !locks.los && locks.tr && locks.mimo && locks.src && locks.fine && locks.cpr && locks.frm;
}

// Invariants checked on every cycle of the random runs
void check_outputs() {
  int s = state();
  bool down = s != TRACK || !all_locked();
  check(dut->lock_down == down, "cycle %llu lock_down %d in %s", (unsigned long long)cycle,
        dut->lock_down, kStateName[s]);
  check(dut->out_enable == !down, "cycle %llu out_enable %d in %s",
        (unsigned long long)cycle, dut->out_enable, kStateName[s]);
  bool restart = s == IDLE || s == COLD || s == SETTLE;
  check(dut->tr_restart == restart && dut->mimo_taps_reset == restart &&
            dut->cpr_restart == restart,
        "restart commands in %s", kStateName[s]);
  check(dut->frm_hunt_en || !(s == HUNT || s == TRACK || s == REHUNT), "hunt off in %s",
        kStateName[s]);
}

void test_reset() {
  begin_group();
  default_timeouts();
  reset();
  check(state() == IDLE, "state %d after reset", state());
  check(dut->tr_restart && dut->mimo_taps_reset && dut->src_restart && dut->cpr_restart,
        "restarts low in IDLE");
  check(!dut->out_enable && dut->lock_down, "output open in IDLE");
  check(!dut->foe_coarse_run && !dut->foe_fine_en && !dut->frm_hunt_en, "runs high in IDLE");
  check(dut->seq_conj == 0 && dut->seq_swap == 0, "hypotheses");
  check(!dut->state_change && !dut->timeout, "pulses after reset");
  for (int i = 0; i < 100; ++i) tick();
  check(state() == IDLE, "left IDLE without enable");
  end_group("reset");
}

void test_order() {
  begin_group();
  default_timeouts();
  start();
  check(state() == COLD, "enable gives %s", kStateName[state()]);
  check(dut->state_change == 1, "no state_change on COLD entry");
  int cold_cycles = 0;
  while (state() == COLD && cold_cycles < 1000) {
    check(dut->tr_restart && dut->mimo_taps_reset && dut->src_restart && dut->cpr_restart,
          "restarts dropped in COLD");
    check(!dut->foe_coarse_run, "coarse run in COLD");
    ++cold_cycles;
    tick();
  }
  check(cold_cycles == 64, "COLD lasted %d cycles", cold_cycles);
  check(state() == SETTLE, "after COLD %s", kStateName[state()]);

  for (int i = 0; i < 20; ++i) tick();
  check(state() == SETTLE, "SETTLE left without gsop_settled");
  check(dut->tr_restart && dut->mimo_taps_reset && dut->src_restart && dut->cpr_restart,
        "restarts dropped in SETTLE");
  check(!dut->foe_coarse_run, "coarse run in SETTLE");
  locks.gsop = true;
  locks.los = true;
  for (int i = 0; i < 5; ++i) tick();
  check(state() == SETTLE, "SETTLE left during los");
  locks.los = false;
  tick();
  check(state() == TIMING, "gsop_settled gives %s", kStateName[state()]);
  check(dut->foe_coarse_run && dut->mimo_hold && !dut->tr_restart, "TIMING commands");

  // tr_lock must stand for 192 cycles, and a drop starts the count again
  locks.tr = true;
  for (int i = 0; i < 150; ++i) tick();
  locks.tr = false;
  tick();
  locks.tr = true;
  for (int i = 0; i < 192; ++i) tick();
  check(state() == TIMING, "TIMING left after %d cycles of tr_lock", 192);
  tick();
  check(state() == EQUALIZE, "tr_lock gives %s", kStateName[state()]);
  check(dut->mimo_center_en && dut->mimo_mucma_en && !dut->mimo_hold, "EQUALIZE commands");

  locks.mimo = true;
  tick();
  check(state() == SOURCE, "mimo_lock gives %s", kStateName[state()]);
  check(!dut->mimo_center_en && !dut->mimo_mucma_en, "centering left on in SOURCE");
  int dwell = wait_state(COARSE, 1000);
  check(dwell == limit_cycles(SOURCE), "SOURCE dwell %d", dwell);

  for (int i = 0; i < 10; ++i) tick();
  check(state() == COARSE, "COARSE left without coarse_done");
  locks.coarse = true;
  tick();
  check(state() == FINE, "coarse_done gives %s", kStateName[state()]);
  check(dut->foe_fine_en && dut->foe_coarse_run && !dut->foe_freq_hold, "FINE commands");

  locks.fine = true;
  tick();
  check(state() == PHASE, "fine_lock gives %s", kStateName[state()]);
  locks.cpr = true;
  tick();
  check(state() == HUNT, "cpr_lock gives %s", kStateName[state()]);
  check(dut->frm_hunt_en && dut->lock_down && !dut->out_enable, "HUNT commands");
  locks.frm = true;
  tick();
  check(state() == TRACK, "frm_lock gives %s", kStateName[state()]);
  check(dut->out_enable && !dut->lock_down, "TRACK output");
  check(dut->foe_fine_en && dut->foe_coarse_run && dut->frm_hunt_en, "TRACK commands");
  for (int i = 0; i < 3000; ++i) {
    tick();
    check_outputs();
  }
  check(state() == TRACK, "TRACK not held");
  end_group("acquisition order");
}

void test_timeouts() {
  begin_group();
  const int acquiring[] = {SETTLE, TIMING, EQUALIZE, COARSE, FINE, PHASE, HUNT};
  for (int target : acquiring) {
    default_timeouts();
    timeouts[target] = 3 + target % 4;
    if (target == PHASE) timeouts[target] = 0;
    start();
    if (!acquire_to(target)) {
      check(false, "could not reach %s", kStateName[target]);
      continue;
    }
    int stay = 0;
    bool pulse_early = false;
    while (state() == target && stay < 100000) {
      pulse_early |= dut->timeout;
      ++stay;
      if (target == COARSE) locks.coarse = false;
      tick();
    }
    check(state() == COLD, "%s timed out to %s", kStateName[target], kStateName[state()]);
    check(stay == limit_cycles(target), "%s lasted %d, expected %d", kStateName[target], stay,
          limit_cycles(target));
    check(dut->timeout == 1 && dut->state_change == 1, "%s timeout pulse missing",
          kStateName[target]);
    check(!pulse_early, "timeout pulsed early in %s", kStateName[target]);
    tick();
    check(dut->timeout == 0, "timeout pulse longer than a cycle");
  }
  end_group("state timeouts");
}

void reach_track() {
  default_timeouts();
  start();
  if (!acquire_to(TRACK)) check(false, "could not reach TRACK");
}

void test_hypotheses() {
  begin_group();
  default_timeouts();
  timeouts[TIMING] = 1;
  start();
  // Timing never locks: conjugation alternates on every attempt
  int expected_conj = 0;
  for (int attempt = 0; attempt < 6; ++attempt) {
    if (!acquire_to(TIMING)) {
      check(false, "attempt %d did not reach TIMING", attempt);
      break;
    }
    check(dut->seq_conj == expected_conj, "attempt %d conj %d", attempt, dut->seq_conj);
    locks.gsop = true;
    locks.tr = false;
    if (wait_state(COLD, 200) < 0) check(false, "attempt %d no timeout", attempt);
    expected_conj ^= 1;
    tick();
  }

  // An equalizer timeout also flips the conjugation
  default_timeouts();
  start();
  acquire_to(EQUALIZE);
  int conj = dut->seq_conj;
  wait_state(COLD, 2000);
  check(dut->seq_conj == (conj ^ 1), "conj not flipped after EQUALIZE timeout");
  dut->cfg_enable = 0;
  tick();
  check(state() == IDLE && dut->seq_conj == 0, "IDLE keeps hypotheses");

  // A loss of the equalizer in SOURCE flips it too
  default_timeouts();
  start();
  acquire_to(SOURCE);
  conj = dut->seq_conj;
  locks.mimo = false;
  tick();
  check(state() == COLD && dut->seq_conj == (conj ^ 1), "equalizer loss in SOURCE: %s conj %d",
        kStateName[state()], dut->seq_conj);

  // Once the equalizer has held its lock through SOURCE, a cold start keeps the conjugation
  const int later[] = {COARSE, FINE, PHASE, HUNT};
  for (int target : later) {
    default_timeouts();
    start();
    locks.tr = false;
    timeouts[TIMING] = 1;
    locks.gsop = true;
    acquire_to(TIMING);
    wait_state(COLD, 200);
    timeouts[TIMING] = 12;
    check(dut->seq_conj == 1, "timing timeout did not flip");
    if (!acquire_to(target)) check(false, "could not reach %s", kStateName[target]);
    if (target == COARSE) locks.coarse = false;
    int stay = wait_state(COLD, 100000);
    check(stay > 0 && dut->timeout, "%s did not time out", kStateName[target]);
    check(dut->seq_conj == 1, "%s timeout flipped the conjugation", kStateName[target]);
  }
  reach_track();
  locks.mimo = false;
  tick();
  check(state() == COLD && dut->seq_conj == 0, "equalizer loss in TRACK: %s conj %d",
        kStateName[state()], dut->seq_conj);
  end_group("conj hypothesis");
}

// A frame found conjugated moves the conjugation to ingress with a cold start, once until a frame
// lock without conjugation confirms it
void test_conj_move() {
  begin_group();
  default_timeouts();
  start();
  locks.frm_conj = true;
  if (!acquire_to(HUNT)) check(false, "could not reach HUNT");
  check(dut->seq_conj == 0, "first attempt conj %d", dut->seq_conj);
  locks.frm = true;
  tick();
  check(state() == COLD && dut->state_change && !dut->timeout, "conjugated frame gives %s",
        kStateName[state()]);
  check(dut->seq_conj == 1 && !dut->out_enable && dut->lock_down, "move conj %d",
        dut->seq_conj);

  // The moved attempt finds the frame plain and tracks
  locks = Locks();
  if (!acquire_to(HUNT)) check(false, "moved attempt did not reach HUNT");
  check(dut->seq_conj == 1, "moved attempt conj %d", dut->seq_conj);
  locks.frm = true;
  tick();
  check(state() == TRACK && dut->seq_conj == 1, "plain frame after the move gives %s",
        kStateName[state()]);

  // A cold start from TRACK keeps it, and a later conjugated frame moves it again
  locks.mimo = false;
  tick();
  check(state() == COLD && dut->seq_conj == 1, "cold from TRACK conj %d", dut->seq_conj);
  locks = Locks();
  locks.frm_conj = true;
  acquire_to(HUNT);
  locks.frm = true;
  tick();
  check(state() == COLD && dut->seq_conj == 0, "second move gives %s conj %d",
        kStateName[state()], dut->seq_conj);

  // A frame still conjugated after the move is taken as it is
  locks = Locks();
  locks.frm_conj = true;
  acquire_to(HUNT);
  locks.frm = true;
  tick();
  check(state() == TRACK && dut->seq_conj == 0 && dut->out_enable,
        "conjugated frame after a move gives %s", kStateName[state()]);

  // The same holds in REHUNT, where the moved flag stays set while the frame keeps conj
  locks.frm = false;
  tick();
  check(state() == REHUNT, "frame loss gives %s", kStateName[state()]);
  locks.frm = true;
  tick();
  check(state() == TRACK && dut->seq_conj == 0, "conjugated re-hunt after a move gives %s",
        kStateName[state()]);

  // Without a move pending, a conjugated frame found in REHUNT moves the conjugation
  default_timeouts();
  reach_track();
  locks.frm = false;
  tick();
  locks.frm_conj = true;
  locks.frm = true;
  tick();
  check(state() == COLD && dut->seq_conj == 1, "conjugated re-hunt gives %s conj %d",
        kStateName[state()], dut->seq_conj);

  // IDLE forgets the move
  dut->cfg_enable = 0;
  tick();
  dut->cfg_enable = 1;
  tick();
  locks = Locks();
  locks.frm_conj = true;
  acquire_to(HUNT);
  locks.frm = true;
  tick();
  check(state() == COLD && dut->seq_conj == 1, "move after IDLE gives %s conj %d",
        kStateName[state()], dut->seq_conj);
  end_group("conj move");
}

void test_frame_fallback() {
  begin_group();
  reach_track();
  for (int use = 1; use <= fallback_limit + 1; ++use) {
    locks.frm = false;
    tick();
    if (use <= fallback_limit) {
      check(state() == REHUNT, "frame loss %d gives %s", use, kStateName[state()]);
      check(dut->mimo_hold && dut->frm_hunt_en && !dut->out_enable && dut->lock_down,
            "REHUNT commands");
      for (int i = 0; i < 30; ++i) tick();
      locks.frm = true;
      tick();
      check(state() == TRACK, "re-hunt gives %s", kStateName[state()]);
      for (int i = 0; i < 10; ++i) tick();
    } else {
      check(state() == COLD, "frame loss %d over the limit gives %s", use, kStateName[state()]);
    }
  }

  // Long enough in TRACK clears the count
  reach_track();
  for (int use = 0; use < fallback_limit; ++use) {
    locks.frm = false;
    tick();
    locks.frm = true;
    tick();
  }
  for (int i = 0; i < limit_cycles(TRACK) + kUnit; ++i) tick();
  locks.frm = false;
  tick();
  check(state() == REHUNT, "count not cleared by TRACK time, %s", kStateName[state()]);

  // The hunt timeout goes cold
  int stay = wait_state(COLD, 100000);
  check(stay == limit_cycles(REHUNT), "REHUNT lasted %d", stay);
  check(dut->timeout, "REHUNT timeout pulse");

  // A limit of 0 escalates on the first use
  fallback_limit = 0;
  reach_track();
  locks.frm = false;
  tick();
  check(state() == COLD, "limit 0 frame loss gives %s", kStateName[state()]);
  fallback_limit = 3;
  end_group("fallback frame");
}

void test_carrier_fallback() {
  begin_group();
  reach_track();
  for (int use = 1; use <= fallback_limit + 1; ++use) {
    locks.disagree = true;
    tick();
    locks.disagree = false;
    if (use > fallback_limit) {
      check(state() == COLD, "disagreement %d over the limit gives %s", use, kStateName[state()]);
      break;
    }
    check(state() == COARSE, "disagreement gives %s", kStateName[state()]);
    int low = 0;
    while (!dut->foe_coarse_run && low < 1000) {
      locks.coarse = false;
      locks.fine = false;
      ++low;
      tick();
    }
    check(low == kUnit, "coarse run low for %d cycles", low);
    check(state() == COARSE, "COARSE left during the restart");
    check(!dut->foe_fine_en, "fine loop on during the new coarse estimate");
    for (int i = 0; i < 20; ++i) tick();
    check(state() == COARSE, "COARSE left without coarse_done");
    if (!acquire_to(TRACK)) check(false, "carrier fallback %d did not return", use);
  }

  // Fine lock loss and phase lock loss
  reach_track();
  locks.fine = false;
  tick();
  check(state() == COARSE, "fine loss gives %s", kStateName[state()]);
  acquire_to(TRACK);
  locks.cpr = false;
  tick();
  check(state() == PHASE, "phase loss gives %s", kStateName[state()]);
  locks.cpr = true;
  tick();
  check(state() == HUNT, "phase relock gives %s", kStateName[state()]);
  tick();
  check(state() == TRACK, "held frame lock gives %s", kStateName[state()]);
  end_group("fallback carrier");
}

void test_source_fallback() {
  begin_group();
  reach_track();
  for (int use = 1; use <= fallback_limit + 2; ++use) {
    locks.src = false;
    tick();
    if (use > fallback_limit + 1) {
      check(state() == COLD, "source loss %d gives %s", use, kStateName[state()]);
      break;
    }
    check(state() == Y_RESTART, "source loss %d gives %s", use, kStateName[state()]);
    bool mucma = use == fallback_limit + 1;
    int reload = 0;
    while (dut->mimo_y_restart && reload < 1000) {
      check(dut->src_restart, "src_restart not with y_restart");
      check(dut->mimo_mucma_en == mucma, "use %d mucma %d", use, dut->mimo_mucma_en);
      check(!dut->mimo_taps_reset && !dut->tr_restart, "Y restart touched other state");
      locks.src = true;
      ++reload;
      tick();
    }
    check(reload == kUnit, "Y reload held %d cycles", reload);
    check(dut->mimo_mucma_en == mucma, "use %d mucma %d after reload", use, dut->mimo_mucma_en);
    tick();
    check(state() == SOURCE, "after Y restart %s", kStateName[state()]);
    int dwell = wait_state(FINE, 1000);
    check(dwell == limit_cycles(SOURCE), "source check %d", dwell);
    if (!acquire_to(TRACK)) check(false, "source fallback %d did not return", use);
  }

  // The equalizer does not lock again after the Y restart
  reach_track();
  locks.src = false;
  tick();
  locks.src = true;
  locks.mimo = false;
  int stay = wait_state(COLD, 100000);
  check(stay == limit_cycles(Y_RESTART), "Y_RESTART lasted %d", stay);
  check(dut->timeout, "Y_RESTART timeout pulse");
  end_group("fallback source");
}

void test_timing_fallback() {
  begin_group();
  reach_track();
  locks.tr = false;
  tick();
  check(state() == HOLDOVER, "timing loss gives %s", kStateName[state()]);
  check(!dut->tr_freewheel && dut->mimo_hold && dut->foe_freq_hold && !dut->tr_restart,
        "HOLDOVER commands");
  for (int i = 0; i < 100; ++i) tick();
  locks.tr = true;
  tick();
  check(state() == EQUALIZE, "timing return gives %s", kStateName[state()]);
  check(!dut->mimo_center_en && !dut->mimo_mucma_en && dut->foe_freq_hold,
        "warm EQUALIZE commands");
  tick();
  check(state() == SOURCE, "warm EQUALIZE gives %s", kStateName[state()]);
  wait_state(FINE, 1000);
  check(state() == FINE, "warm path skips COARSE");
  if (!acquire_to(TRACK)) check(false, "timing fallback did not return");

  locks.tr = false;
  tick();
  int stay = wait_state(COLD, 100000);
  check(stay == limit_cycles(HOLDOVER), "HOLDOVER lasted %d", stay);
  check(dut->timeout, "HOLDOVER timeout pulse");

  // Escalation
  reach_track();
  for (int use = 1; use <= fallback_limit + 1; ++use) {
    locks.tr = false;
    tick();
    if (use > fallback_limit) {
      check(state() == COLD, "timing loss %d over the limit gives %s", use, kStateName[state()]);
      break;
    }
    locks.tr = true;
    acquire_to(TRACK);
  }
  end_group("fallback timing");
}

void test_los_fallback() {
  begin_group();
  reach_track();
  locks.los = true;
  tick();
  check(state() == LOS_HOLD, "los gives %s", kStateName[state()]);
  check(dut->tr_freewheel && dut->mimo_hold && dut->foe_freq_hold && !dut->tr_restart &&
            !dut->mimo_taps_reset && dut->lock_down,
        "LOS_HOLD commands");
  for (int i = 0; i < 300; ++i) tick();
  locks.los = false;
  locks.tr = false;
  tick();
  check(state() == TIMING, "signal return gives %s", kStateName[state()]);
  check(!dut->tr_restart && dut->mimo_hold && dut->foe_freq_hold && !dut->mimo_taps_reset,
        "warm TIMING commands");
  if (!acquire_to(TRACK)) check(false, "warm restart did not return");

  // Hold timeout
  locks.los = true;
  tick();
  int stay = wait_state(COLD, 1000000);
  check(stay == limit_cycles(LOS_HOLD), "LOS_HOLD lasted %d", stay);

  // Warm restart that times out goes cold
  reach_track();
  locks.los = true;
  tick();
  locks.los = false;
  locks.tr = false;
  tick();
  check(state() == TIMING, "warm restart %s", kStateName[state()]);
  stay = wait_state(COLD, 100000);
  check(stay == limit_cycles(TIMING), "warm TIMING lasted %d", stay);

  // Escalation
  reach_track();
  for (int use = 1; use <= fallback_limit + 1; ++use) {
    locks.los = true;
    tick();
    if (use > fallback_limit) {
      check(state() == COLD, "los %d over the limit gives %s", use, kStateName[state()]);
      break;
    }
    check(state() == LOS_HOLD, "los %d gives %s", use, kStateName[state()]);
    locks.los = false;
    tick();
    if (!acquire_to(TRACK)) check(false, "los fallback %d did not return", use);
  }
  end_group("fallback los");
}

void test_enable() {
  begin_group();
  default_timeouts();
  start();
  acquire_to(FINE);
  dut->cfg_enable = 0;
  tick();
  check(state() == IDLE, "enable low gives %s", kStateName[state()]);
  check(dut->tr_restart && !dut->foe_fine_en, "IDLE commands");
  end_group("enable");
}

// Reset in the middle of tracking and of a fallback, with enable already high when it ends
void test_reset_mid() {
  begin_group();
  reach_track();
  dut->rst_n = 0;
  tick();
  check(state() == IDLE && !dut->out_enable && dut->lock_down && dut->tr_restart,
        "reset from TRACK gives %s", kStateName[state()]);
  for (int i = 0; i < 3; ++i) tick();
  dut->rst_n = 1;
  apply();
  check(state() == IDLE && !dut->state_change, "first cycle after reset in %s",
        kStateName[state()]);
  tick();
  check(state() == COLD && dut->state_change && dut->seq_conj == 0, "second cycle in %s",
        kStateName[state()]);

  // The fallback counts do not survive the reset
  reach_track();
  for (int use = 0; use < fallback_limit; ++use) {
    locks.frm = false;
    tick();
    locks.frm = true;
    tick();
  }
  Locks held = locks;
  dut->rst_n = 0;
  for (int i = 0; i < 4; ++i) tick();
  dut->rst_n = 1;
  locks = held;
  locks.tr = locks.mimo = locks.fine = locks.cpr = locks.frm = locks.coarse = false;
  tick();
  if (!acquire_to(TRACK)) check(false, "no TRACK after reset");
  locks.frm = false;
  tick();
  check(state() == REHUNT, "count survived reset, %s", kStateName[state()]);
  end_group("reset in operation");
}

// Random locks: every state leaves within its timeout, the outputs follow the rules, and the
// time between visits to TRACK or COLD stays bounded.
void test_random(uint32_t seed) {
  begin_group();
  std::mt19937 rng(seed);
  for (int s = 0; s < STATES; ++s) timeouts[s] = 1 + rng() % 4;
  timeouts[TIMING] += 5;  // beyond the 192 cycles of the timing dwell
  fallback_limit = 1 + rng() % 3;
  reset();
  dut->cfg_enable = 1;
  int total = 0;
  for (int s = 0; s < STATES; ++s) total += limit_cycles(s);
  const int bound = (5 * (fallback_limit + 2) + 1) * total;
  int in_state = 0;
  int since_anchor = 0;
  int last = -1;
  long visits[STATES] = {};
  for (int n = 0; n < 400000; ++n) {
    // Units follow their commands, the waited-for lock arrives after a random delay, and any
    // lock can drop at any time.
    if (dut->tr_restart) locks.tr = locks.mimo = locks.fine = locks.cpr = locks.frm = false;
    if (dut->src_restart) locks.src = true;
    if (!dut->foe_coarse_run) locks.coarse = false;
    if (!dut->foe_fine_en) locks.fine = false;
    if (rng() % 40 == 0) {
      switch (state()) {
        case SETTLE: locks.gsop = true; locks.los = false; break;
        case TIMING: case HOLDOVER: locks.tr = true; break;
        case EQUALIZE: case Y_RESTART: locks.mimo = true; break;
        case COARSE: locks.coarse = dut->foe_coarse_run; break;
        case FINE: locks.fine = true; break;
        case PHASE: locks.cpr = true; break;
        case HUNT: case REHUNT: locks.frm = true; locks.frm_conj = rng() % 4 == 0; break;
        case LOS_HOLD: locks.los = false; break;
        default: break;
      }
    }
    if (rng() % 300 == 0) locks.disagree = false;
    if (rng() % 1500 == 0) {
      switch (rng() % 9) {
        case 0: locks.los = true; break;
        case 1: locks.tr = false; break;
        case 2: locks.mimo = false; break;
        case 3: locks.src = false; break;
        case 4: locks.fine = false; break;
        case 5: locks.disagree = true; break;
        case 6: locks.cpr = false; break;
        case 7: locks.frm = false; break;
        default: locks.gsop = false; break;
      }
    }
    apply();
    check_outputs();
    tick();
    int s = state();
    if (s != last) ++visits[s];
    in_state = (s == last) ? in_state + 1 : 1;
    last = s;
    if (s != IDLE && s != TRACK) {
      check(in_state <= limit_cycles(s), "%s held %d cycles", kStateName[s], in_state);
    }
    since_anchor = (s == TRACK || s == COLD) ? 0 : since_anchor + 1;
    check(since_anchor <= bound, "no TRACK or COLD for %d cycles", since_anchor);
  }
  for (int s = 0; s < STATES; ++s) {
    if (s != IDLE) check(visits[s] > 0, "%s never visited", kStateName[s]);
  }
  fallback_limit = 3;
  end_group("random locks");
}

}  // namespace

int main(int argc, char** argv) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  dut = new Vtg_seq{context};
  std::string test = "all";
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoul(argv[i] + 6, nullptr, 0);
    if (!strcmp(argv[i], "+trace")) trace = true;
  }
  auto want = [&](const char* name) { return test == "all" || test == name; };

  if (want("reset")) test_reset();
  if (want("order")) test_order();
  if (want("timeouts")) test_timeouts();
  if (want("hypotheses")) test_hypotheses();
  if (want("conj_move")) test_conj_move();
  if (want("frame")) test_frame_fallback();
  if (want("carrier")) test_carrier_fallback();
  if (want("source")) test_source_fallback();
  if (want("timing")) test_timing_fallback();
  if (want("los")) test_los_fallback();
  if (want("enable")) test_enable();
  if (want("reset_mid")) test_reset_mid();
  if (want("random")) test_random(seed);

  dut->final();
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  delete dut;
  delete context;
  return unit::summary("tg_seq");
}
