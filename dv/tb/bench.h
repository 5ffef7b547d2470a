// Top-level bench: tg_top with its port models, scoreboard and checks shared by every test
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vtg_top.h"
#include "apb.h"
#include "axis.h"
#include "registers.h"
#include "scoreboard.h"
#include "stimulus.h"
#include "verilated.h"

class Bench {
 public:
  static constexpr uint64_t kAssertFromCycle = 4;

  Bench(VerilatedContext* context, const Stimulus& stim, uint32_t seed, uint64_t watchdog)
      : context_(context),
        top(new Vtg_top(context, "tg_top")),
        stim(stim),
        ready(seed),
        axis(top.get(), stim.ns),
        board(stim),
        apb(top.get(), [this] { step(); }),
        watchdog(watchdog) {
    top->clk = 0;
    top->rst_n = 0;
    top->s_adc_valid = 0;
    top->m_axis_tready = 1;
    // The checkers wait for the reset to reach every register, because the units take it
    // through registers of their own that start from random values
    context_->assertOn(false);
    top->eval();
    port_log_ = fopen("writes.txt", "w");
    beat_log_ = fopen("beats.bin", "wb");
  }

  ~Bench() {
    top->final();
    if (port_log_) {
      fprintf(port_log_, "end %lu\n", static_cast<unsigned long>(cycle));
      fclose(port_log_);
    }
    if (beat_log_) fclose(beat_log_);
  }

  // A bare plusarg such as +strict_commit
  bool option(const char* name) const {
    const char* match = context_->commandArgsPlusMatch(name);
    return match && *match;
  }

  // One clock cycle: drive inputs, sample the ports before the edge, then the edge
  void step() {
    if (stream_on && position < stim.cycles) {
      top->s_adc_valid = stim.valid(position);
      put_bytes(top->s_adc_xi_data, stim.lane(position, 0), stim.ns);
      put_bytes(top->s_adc_xq_data, stim.lane(position, 1), stim.ns);
      put_bytes(top->s_adc_yi_data, stim.lane(position, 2), stim.ns);
      put_bytes(top->s_adc_yq_data, stim.lane(position, 3), stim.ns);
      position++;
    } else {
      top->s_adc_valid = 0;
    }
    top->m_axis_tready = ready.next();
    top->clk = 0;
    top->eval();
    context_->timeInc(1);

    apb.sample();
    log_ports();
    Beat beat;
    if (axis.sample(cycle, beat)) {
      board.on_beat(beat);
      log_beat(beat);
      last_beat = beat;
      if (beat_hook) beat_hook(beat);
    }

    top->clk = 1;
    top->eval();
    context_->timeInc(1);
    cycle++;
    if (cycle == kAssertFromCycle) context_->assertOn(true);
    if (cycle >= watchdog && !timed_out) {
      timed_out = true;
      fprintf(stderr, "watchdog: %lu cycles\n", static_cast<unsigned long>(cycle));
    }
    if (context_->gotFinish()) timed_out = true;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !timed_out; i++) step();
  }

  bool stimulus_left() const { return position < stim.cycles; }

  void hard_reset(int cycles = 8) {
    top->rst_n = 0;
    run(cycles);
    top->rst_n = 1;
    board.flush();
  }

  // Mode, coefficients into the inactive bank, swap, enable
  bool program() {
    apb.write(kRegMode, static_cast<uint32_t>(stim.mode));
    apb.write(kRegCommit, 1);
    for (int k = 0; k < 8 * stim.ns; k++) apb.write(kRegCoef + 4 * k, stim.coef_word(k));
    apb.write(kRegCdSwap, 1);
    bool taken = false;
    for (int poll = 0; poll < 400 && !timed_out; poll++) {
      if (!(apb.read(kRegStatus) & kStatusSwapPending)) {
        taken = true;
        break;
      }
      run(8);
    }
    if (!taken) fprintf(stderr, "program: CD bank swap still pending\n");
    apb.write(kRegCtrl, kCtrlEnable);
    return taken;
  }

  // Logs a change of the sequencer state seen in STATUS
  void poll_status() {
    uint32_t status = apb.read(kRegStatus);
    if ((status & kStatusStateMask) != last_state_) {
      last_state_ = status & kStatusStateMask;
      printf("status: cycle %lu state %u status 0x%08x\n", static_cast<unsigned long>(cycle), last_state_, status);
    }
  }

  // Runs until the first beat after the given count
  bool wait_beat(uint64_t limit, uint64_t after_beats) {
    uint64_t start = cycle;
    while (!timed_out && stimulus_left() && cycle - start < limit && board.beats <= after_beats) {
      run(256);
      if (((cycle - start) & 0x3FF) < 256) poll_status();
    }
    return board.beats > after_beats;
  }

  // Plays the rest of the stimulus and stops with it. Past its end s_adc_valid stays low, which
  // breaks the ADC contract, so the locks drop and nothing after that is checked.
  void run_rest() {
    while (stimulus_left() && !timed_out) {
      run(std::min<uint64_t>(1024, stim.cycles - position));
      if (stimulus_left()) poll_status();
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtg_top> top;
  const Stimulus& stim;
  ReadyPattern ready;
  AxisMonitor axis;
  Scoreboard board;
  Apb apb;
  uint64_t watchdog;
  uint64_t cycle = 0;
  size_t position = 0;
  bool stream_on = true;
  bool timed_out = false;
  Beat last_beat;
  std::function<void(const Beat&)> beat_hook;

 private:
  uint32_t last_state_ = 0xFF;
  FILE* port_log_ = nullptr;
  FILE* beat_log_ = nullptr;
  int last_rst_n_ = -1;
  int last_tready_ = -1;

  // Reset and tready changes and completed register writes, each with its cycle, so that the
  // bit-true model can replay them. A write takes effect at the end of its cycle.
  void log_ports() {
    if (!port_log_) return;
    if (top->rst_n != last_rst_n_) {
      last_rst_n_ = top->rst_n;
      fprintf(port_log_, "reset %lu %d\n", static_cast<unsigned long>(cycle), last_rst_n_);
    }
    if (top->m_axis_tready != last_tready_) {
      last_tready_ = top->m_axis_tready;
      fprintf(port_log_, "ready %lu %d\n", static_cast<unsigned long>(cycle), last_tready_);
    }
    if (top->s_apb_psel && top->s_apb_penable && top->s_apb_pready && top->s_apb_pwrite)
      fprintf(port_log_, "write %lu 0x%04x 0x%08x 0x%x %d\n", static_cast<unsigned long>(cycle),
              static_cast<unsigned>(top->s_apb_paddr), static_cast<unsigned>(top->s_apb_pwdata),
              static_cast<unsigned>(top->s_apb_pstrb), top->s_apb_pslverr ? 1 : 0);
  }

  // Every beat in the format that the acceptance judge reads: cycle, flags (tuser, tlast), data
  void log_beat(const Beat& beat) {
    if (!beat_log_) return;
    uint64_t stamp = beat.cycle;
    uint8_t flags = (beat.user ? 1 : 0) | (beat.last ? 2 : 0);
    fwrite(&stamp, sizeof(stamp), 1, beat_log_);
    fwrite(&flags, 1, 1, beat_log_);
    fwrite(beat.data.data(), 1, beat.data.size(), beat_log_);
  }
};

struct Verdict {
  int failures = 0;
  void check(bool ok, const char* what) {
    if (!ok) {
      failures++;
      fprintf(stderr, "FAIL: %s\n", what);
    }
  }
};

inline uint64_t plusarg(VerilatedContext* context, const char* name, uint64_t fallback) {
  std::string prefix = std::string(name) + "=";
  const char* value = context->commandArgsPlusMatch(prefix.c_str());
  if (value && *value) return std::strtoull(value + prefix.size() + 1, nullptr, 0);
  return fallback;
}

inline std::string plusarg_text(VerilatedContext* context, const char* name, const char* fallback) {
  std::string prefix = std::string(name) + "=";
  const char* value = context->commandArgsPlusMatch(prefix.c_str());
  if (value && *value) return std::string(value + prefix.size() + 1);
  return fallback;
}

// Every unflagged beat from the first to the end of the run against the sent payload
inline void check_placement(Bench& bench, Verdict& verdict, const std::vector<int>& modes = {}) {
  Scoreboard& board = bench.board;
  board.place_unflagged(modes);
  verdict.check(board.rate_known || board.unflagged == 0,
                "an error rate for the per-beat bound (a settled model or a clean channel)");
  verdict.check(board.unplaced == 0, "every unflagged beat placed by an anchor superframe");
  verdict.check(board.strays == 0, "every unflagged beat carries its sent block within the per-beat bound");
  char text[160];
  snprintf(text, sizeof(text), "%lu bits wrong over the placed unflagged beats, allowed %.0f",
           static_cast<unsigned long>(board.placed_errors), board.placed_errors_allowed());
  verdict.check(static_cast<double>(board.placed_errors) <= board.placed_errors_allowed(), text);
}

inline void common_checks(Bench& bench, Verdict& verdict) {
  check_placement(bench, verdict);
  verdict.check(bench.apb.failures == 0, "APB responses");
  verdict.check(bench.axis.failures == 0, "AXI4-Stream handshake");
  verdict.check(bench.board.structure_errors == 0, "superframe structure (tlast every 63 beats, cut ones flagged)");
  verdict.check(bench.board.keep_errors == 0, "tkeep pattern and unkept bytes");
  verdict.check(bench.board.rotated_blocks == 0, "no unflagged block a quadrant off");
}
