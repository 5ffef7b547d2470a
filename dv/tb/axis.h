// AXI4-Stream sink: tready patterns and the beat monitor
#pragma once

#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vtg_top.h"
#include "stimulus.h"

enum class Ready { always, contract, outside, held_low };

// The FEC contract allows one low cycle in any 64 and at most 8 in any 512. The random
// pattern places single low cycles 64 to 95 cycles apart, and the outside pattern drops
// tready for 24 cycles every 256.
class ReadyPattern {
 public:
  explicit ReadyPattern(uint32_t seed) : rng_(seed) {}

  void set(Ready mode) { mode_ = mode; }
  Ready mode() const { return mode_; }

  bool next() {
    bool ready = true;
    switch (mode_) {
      case Ready::always:
        break;
      case Ready::contract:
        if (countdown_ == 0) {
          ready = false;
          countdown_ = 64 + static_cast<int>(rng_() % 32);
        }
        countdown_--;
        break;
      case Ready::outside:
        ready = (phase_ % 256) >= 24;
        phase_++;
        break;
      case Ready::held_low:
        ready = false;
        break;
    }
    low_cycles += !ready;
    return ready;
  }

  uint64_t low_cycles = 0;

 private:
  std::mt19937 rng_;
  Ready mode_ = Ready::always;
  int countdown_ = 64;
  uint64_t phase_ = 0;
};

struct Beat {
  uint64_t cycle = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> keep;
  bool last = false;
  bool user = false;
};

class AxisMonitor {
 public:
  AxisMonitor(Vtg_top* top, int ns) : top_(top), data_bytes_((ns / 2 - 1) * 4), keep_bits_((ns / 2 - 1) * 4) {}

  // Called before every rising edge; returns true and fills beat when one transfers
  bool sample(uint64_t cycle, Beat& beat) {
    if (!top_->rst_n) {
      held_ = false;
      return false;
    }
    if (!top_->m_axis_tvalid) {
      if (held_) {
        fprintf(stderr, "axis: tvalid dropped without a transfer at cycle %lu\n", static_cast<unsigned long>(cycle));
        failures++;
      }
      held_ = false;
      return false;
    }
    capture(cycle, beat);
    if (held_ && (beat.data != held_beat_.data || beat.keep != held_beat_.keep || beat.last != held_beat_.last ||
                  beat.user != held_beat_.user)) {
      fprintf(stderr, "axis: presented beat changed before its transfer at cycle %lu\n",
              static_cast<unsigned long>(cycle));
      failures++;
    }
    presented++;
    if (top_->m_axis_tready) {
      held_ = false;
      transfers++;
      return true;
    }
    held_ = true;
    held_beat_ = beat;
    return false;
  }

  bool holding() const { return held_; }
  const Beat& held_beat() const { return held_beat_; }

  int failures = 0;
  uint64_t presented = 0;
  uint64_t transfers = 0;

 private:
  void capture(uint64_t cycle, Beat& beat) {
    beat.cycle = cycle;
    beat.data.resize(data_bytes_);
    get_bytes(top_->m_axis_tdata, beat.data.data(), data_bytes_);
    std::vector<uint8_t> keep_bytes((keep_bits_ + 7) / 8);
    get_bytes(top_->m_axis_tkeep, keep_bytes.data(), static_cast<int>(keep_bytes.size()));
    beat.keep.assign(keep_bits_, 0);
    for (int i = 0; i < keep_bits_; i++) beat.keep[i] = (keep_bytes[i / 8] >> (i % 8)) & 1;
    beat.last = top_->m_axis_tlast;
    beat.user = top_->m_axis_tuser;
  }

  Vtg_top* top_;
  int data_bytes_;
  int keep_bits_;
  bool held_ = false;
  Beat held_beat_;
};
