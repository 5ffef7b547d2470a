#include "tg_model_demap.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace tgm {

namespace {

constexpr int kDataRoom = 31;

int bit_errors(const Sample& s, int ref) {
  int b0 = s.i < 0;
  int b1 = s.q < 0;
  return (b0 != (ref & 1)) + (b1 != ((ref >> 1) & 1));
}

int component_decision(Mode mode, int y) {
  if (mode == Mode::qpsk) return y >= 0 ? kLevelA : -kLevelA;
  int magnitude = std::abs(y) >= 2 * kLevelSmall ? 3 * kLevelSmall : kLevelSmall;
  return y >= 0 ? magnitude : -magnitude;
}

int component_fold(Mode mode, int y) {
  if (mode == Mode::qpsk) return std::abs(y);
  return std::abs(std::abs(y) - 2 * kLevelSmall);
}

}  // namespace

int demap_metric(Mode mode, int bit, const Sample& s) {
  const int two_a = 2 * kLevelSmall;
  auto g = [&](int y) {
    if (y > two_a) return 2 * (y - kLevelSmall);
    if (y < -two_a) return 2 * (y + kLevelSmall);
    return y;
  };
  if (mode == Mode::qpsk) {
    if (bit == 0) return s.i;
    if (bit == 1) return s.q;
    return 0;
  }
  switch (bit) {
    case 0: return g(s.i);
    case 1: return std::abs(s.i) - two_a;
    case 2: return g(s.q);
    default: return std::abs(s.q) - two_a;
  }
}

int demap_llr(int metric, int scale) {
  int64_t product = static_cast<int64_t>(metric) * scale;
  return static_cast<int>(saturate_symmetric(floor_shift(product + 2048, 12), 7));
}

int log2_fixed(uint64_t x) {
  static int table[256];
  static bool ready = false;
  if (!ready) {
    for (int f = 0; f < 256; ++f) table[f] = static_cast<int>(std::lround(256.0 * std::log2(1.0 + f / 256.0)));
    ready = true;
  }
  if (x == 0) x = 1;
  int p = 63;
  while (!((x >> p) & 1)) --p;
  int f = p >= 8 ? static_cast<int>((x >> (p - 8)) & 0xFF) : static_cast<int>((x << (8 - p)) & 0xFF);
  return 256 * p + table[f];
}

int db_fixed(uint64_t numerator, uint64_t denominator) {
  int64_t difference = static_cast<int64_t>(log2_fixed(numerator)) - log2_fixed(denominator);
  return static_cast<int>(saturate(floor_shift(difference * 3083 + 512, 10), 16));
}

DemapModel::DemapModel(int ns, const DemapConfig& config)
    : nsym_(ns / 2), config_(config), mode_seen_(config.mode) {
  pipe_.assign(3, Pending{});
}

DemapBeat DemapModel::pack(const DemapBlock& block) const {
  DemapBeat beat;
  beat.tdata = Bits((nsym_ - 1) * 32);
  beat.tkeep = Bits((nsym_ - 1) * 4);
  beat.suspect = block.suspect;
  beat.tlast = block.last;
  int bits = config_.mode == Mode::qpsk ? 2 : 4;
  for (int s = 0; s < nsym_ - 1; ++s) {
    for (int p = 0; p < 2; ++p) {
      const Sample& symbol = (p ? block.y : block.x)[s + 1];
      for (int j = 0; j < bits; ++j) {
        int llr = demap_llr(demap_metric(config_.mode, j, symbol), config_.llr_scale);
        beat.tdata.set(s * 32 + p * 16 + 4 * j, 4, static_cast<uint64_t>(llr) & 0xF);
      }
    }
    for (int b = 0; b < 4; ++b) {
      bool keep = config_.mode == Mode::qam16 || (b & 1) == 0;
      beat.tkeep.set(4 * s + b, 1, keep);
    }
  }
  return beat;
}

void DemapModel::close_superframe() {
  if (!written_) return;
  Entry e;
  e.beat.tdata = Bits((nsym_ - 1) * 32);
  e.beat.tkeep = Bits((nsym_ - 1) * 4);
  for (int s = 0; s < nsym_ - 1; ++s)
    for (int b = 0; b < 4; ++b) e.beat.tkeep.set(4 * s + b, 1, config_.mode == Mode::qam16 || (b & 1) == 0);
  e.beat.tlast = true;
  e.beat.suspect = true;
  fifo_.push_back(e);
  written_ = false;
  ++closes_;
}

void DemapModel::write_stage(const Pending& p, bool out_enable, bool& drop) {
  bool data = p.valid && !p.block.header;
  bool header = p.valid && p.block.header;
  bool last = data && p.block.last;
  int used = static_cast<int>(fifo_.size());

  switch (state_) {
    case State::run:
      if (!out_enable) {
        close_superframe();
        state_ = State::drop;
        if (data) {
          drop = true;
          if (last) state_ = State::wait;
        }
      } else if (header) {
        close_superframe();
        written_ = false;
      } else if (data) {
        if (used < kDataRoom) {
          fifo_.push_back(Entry{pack(p.block)});
          written_ = true;
          if (last) state_ = State::wait;
        } else {
          drop = true;
          close_superframe();
          state_ = last ? State::wait : State::drop;
        }
      }
      break;
    case State::drop:
      if (header) {
        state_ = out_enable ? State::run : State::wait;
        written_ = false;
      } else if (data) {
        drop = true;
        if (last) state_ = State::wait;
      }
      break;
    case State::wait:
      if (header) {
        state_ = out_enable ? State::run : State::wait;
        written_ = false;
      }
      break;
  }
}

void DemapModel::accumulate(const DemapBlock& block) {
  for (int p = 0; p < 2; ++p) {
    const Vector& v = p ? block.y : block.x;
    for (int lane = 1; lane <= nsym_ / 2; ++lane) {
      for (int c = 0; c < 2; ++c) {
        int64_t y = c ? v[lane].q : v[lane].i;
        int64_t z = component_decision(config_.mode, static_cast<int>(y));
        int64_t e = y - z;
        int64_t f = component_fold(config_.mode, static_cast<int>(y));
        sum_p_ += static_cast<uint64_t>(z * z);
        sum_e_ += static_cast<uint64_t>(e * e);
        sum_y_ += static_cast<uint64_t>(y * y);
        sum_v_ += static_cast<uint64_t>(f);
        sum_v2_ += static_cast<uint64_t>(f * f);
      }
    }
  }
}

DemapMonitor DemapModel::finish_window() const {
  int w = std::min(config_.mon_win_log2, 16);
  int components_log2 = w;
  for (int n = nsym_ * 2; n > 1; n >>= 1) ++components_log2;
  int64_t mu = static_cast<int64_t>((sum_v_ << 8) >> components_log2);
  int64_t m2 = static_cast<int64_t>((static_cast<unsigned __int128>(sum_v2_) << 16) >> components_log2);
  int64_t var = m2 - mu * mu;
  if (var <= 0) var = 1;
  DemapMonitor m;
  m.snr_db = db_fixed(sum_p_, sum_e_);
  m.evm = db_fixed(sum_e_, sum_y_);
  m.q_db = db_fixed(static_cast<uint64_t>(mu * mu), static_cast<uint64_t>(var));
  return m;
}

bool DemapModel::idle() const {
  for (const Pending& p : pipe_)
    if (p.valid) return false;
  return fifo_.empty() && !port_valid_;
}

DemapCycleOutput DemapModel::cycle(const DemapCycleInput& in) {
  DemapCycleOutput out;

  if (in.soft_rst) {
    pipe_.assign(3, Pending{});
    fifo_.clear();
    state_ = State::wait;
    written_ = false;
    window_blocks_ = 0;
    sum_p_ = sum_e_ = sum_y_ = sum_v_ = sum_v2_ = 0;
    monitor_events_.clear();
    pilot_errors_ = header_errors_ = 0;
    reopen_close_ = !last_port_tlast_;
    lock_seen_ = false;
    if (port_valid_ && in.tready) port_valid_ = false;
  } else {
    // Read side, on the FIFO as it stands before this edge. A lock_down counts only while the
    // write side is in RUN or a beat waits.
    if (state_ == State::run || !fifo_.empty()) {
      lock_seen_ = lock_seen_ || in.lock_down;
    } else {
      lock_seen_ = false;
    }
    bool accept = port_valid_ && in.tready;
    bool read = !fifo_.empty() && (!port_valid_ || in.tready);
    Entry head;
    if (read) head = fifo_.front();

    // Write side
    Pending stage = pipe_.front();
    pipe_.pop_front();
    bool drop = false;
    if (reopen_close_) {
      // Close the superframe that a soft reset cut short
      written_ = true;
      close_superframe();
      reopen_close_ = false;
    }
    write_stage(stage, in.out_enable && flush_ == 0, drop);
    if (drop) ++drops_;
    out.drop = drop;

    if (read) {
      fifo_.pop_front();
      port_ = head.beat;
      port_tuser_ = head.beat.suspect || lock_seen_;
      lock_seen_ = false;
      port_valid_ = true;
      last_port_tlast_ = head.beat.tlast;
    } else if (accept) {
      port_valid_ = false;
    }

    Pending incoming;
    incoming.valid = in.valid;
    if (in.valid) incoming.block = in.block;
    pipe_.push_back(incoming);

    // Bit errors, two cycles after the block
    out.pilot_bit_errors = pilot_errors_;
    out.header_bit_errors = header_errors_;
    pilot_errors_ = header_errors_ = 0;
    if (in.valid) {
      const DemapBlock& b = in.block;
      if (b.header) {
        int count = 0;
        for (int i = 0; i < nsym_; ++i) count += bit_errors(b.x[i], b.x_ref[i]) + bit_errors(b.y[i], b.y_ref[i]);
        header_errors_ = std::min(count, 255);
      } else {
        pilot_errors_ = bit_errors(b.x[0], b.x_ref[0]) + bit_errors(b.y[0], b.y_ref[0]);
      }
    }

    // Monitor window
    if (in.valid && !in.block.header) {
      accumulate(in.block);
      long window = 1l << std::min(config_.mon_win_log2, 16);
      if (++window_blocks_ >= window) {
        monitor_events_.push_back({cycle_ + 14, finish_window()});
        window_blocks_ = 0;
        sum_p_ = sum_e_ = sum_y_ = sum_v_ = sum_v2_ = 0;
      }
    }
  }

  if (config_.mode != mode_seen_) {
    flush_ = kFlushCycles;
  } else if (flush_) {
    --flush_;
  }
  mode_seen_ = config_.mode;

  while (!monitor_events_.empty() && monitor_events_.front().cycle < cycle_) monitor_events_.pop_front();
  if (!monitor_events_.empty() && monitor_events_.front().cycle == cycle_) {
    monitor_ = monitor_events_.front().value;
    out.mon_valid = true;
    monitor_events_.pop_front();
  }
  out.monitor = monitor_;

  out.tvalid = port_valid_;
  out.beat = port_;
  out.tuser = port_tuser_;
  ++cycle_;
  return out;
}

}  // namespace tgm
