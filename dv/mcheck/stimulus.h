// Symbol-domain stimulus: framed streams cut into vectors, with simple channel faults
#pragma once

#include <deque>
#include <random>
#include <utility>
#include <vector>

#include "tg_model.h"
#include "tg_model_framing.h"

namespace mcheck {

inline tgm::Sample rotate_quadrant(const tgm::Sample& s, int quadrant) {
  tgm::Sample r = s;
  for (int k = 0; k < (quadrant & 3); ++k) r = tgm::Sample{-r.q, r.i};
  return tgm::saturate_sample(r.i, r.q);
}

struct SymbolChannel {
  int lane_offset = 0;     // lane of the first header symbol
  int delay_y = 0;         // extra symbols of delay on Y
  bool swap = false;
  bool conjugate = false;
  int quadrant[2] = {0, 0};
  int noise = 0;           // peak uniform noise per component
  bool garbage = false;    // replace the signal by random QPSK
  bool echo_header = false; // symbol before each header repeats header symbol 0
};

// Framed symbol stream, cut into NSYM-lane vectors at a lane offset
class SymbolSource {
 public:
  SymbolSource(int ns, tgm::Mode mode, uint64_t seed, const SymbolChannel& channel)
      : nsym_(ns / 2), framer_(ns, mode, seed), channel_(channel), rng_(seed ^ 0x5A5A) {
    for (int k = 0; k < channel_.lane_offset; ++k) {
      pending_[0].push_back(random_qpsk());
      pending_[1].push_back(random_qpsk());
    }
    for (int k = 0; k < channel_.delay_y; ++k) pending_[1].push_back(random_qpsk());
    if (channel_.echo_header && channel_.lane_offset > 0) {
      pending_[0].back() = framer_.reference().header_symbol(0, 0);
      if (channel_.delay_y == 0) pending_[1].back() = framer_.reference().header_symbol(1, 0);
    }
  }

  SymbolChannel& channel() { return channel_; }
  const tgm::FrameReference& reference() const { return framer_.reference(); }

  // Quarter-turn step on one polarization from a lane of the next vector
  void slip(int pol, int lane, int delta) { slips_.push_back({pol, lane, delta}); }

  tgm::PolVector next() {
    while (static_cast<int>(pending_[0].size()) < nsym_ || static_cast<int>(pending_[1].size()) < nsym_) refill();
    tgm::PolVector out;
    out.x.resize(nsym_);
    out.y.resize(nsym_);
    for (int k = 0; k < nsym_; ++k) {
      for (const auto& s : slips_)
        if (s.lane == k) channel_.quadrant[s.pol] = (channel_.quadrant[s.pol] + s.delta) & 3;
      tgm::Sample sample[2] = {pending_[0].front(), pending_[1].front()};
      pending_[0].pop_front();
      pending_[1].pop_front();
      if (channel_.garbage) {
        sample[0] = random_qpsk();
        sample[1] = random_qpsk();
      }
      if (channel_.swap) std::swap(sample[0], sample[1]);
      for (int p = 0; p < 2; ++p) {
        tgm::Sample s = sample[p];
        if (channel_.conjugate) s.q = -s.q;
        s = add_noise(rotate_quadrant(s, channel_.quadrant[p]));
        (p ? out.y : out.x)[k] = s;
      }
    }
    slips_.clear();
    return out;
  }

 private:
  struct Slip {
    int pol;
    int lane;
    int delta;
  };

  int nsym_;
  tgm::Framer framer_;
  SymbolChannel channel_;
  std::mt19937_64 rng_;
  std::deque<tgm::Sample> pending_[2];
  std::vector<Slip> slips_;

  tgm::Sample random_qpsk() {
    return tgm::qpsk_symbol(static_cast<int>(rng_() & 1), static_cast<int>(rng_() & 1));
  }

  tgm::Sample add_noise(const tgm::Sample& s) {
    if (channel_.noise <= 0) return s;
    int span = 2 * channel_.noise + 1;
    return tgm::saturate_sample(s.i + static_cast<int>(rng_() % span) - channel_.noise,
                                s.q + static_cast<int>(rng_() % span) - channel_.noise);
  }

  void refill() {
    std::vector<tgm::TxSymbol> x, y;
    framer_.next_block(x, y);
    if (framer_.block() == 0 && channel_.echo_header) {
      x.back().value = framer_.reference().header_symbol(0, 0);
      y.back().value = framer_.reference().header_symbol(1, 0);
    }
    for (auto& s : x) pending_[0].push_back(s.value);
    for (auto& s : y) pending_[1].push_back(s.value);
  }
};

// Vectors that give no header hit: alternating ++ and -- symbols
inline tgm::PolVector quiet_vector(int nsym) {
  tgm::PolVector v;
  for (int k = 0; k < nsym; ++k) {
    int level = (k & 1) ? -tgm::kQpskLevel : tgm::kQpskLevel;
    v.x.push_back(tgm::Sample{level, level});
    v.y.push_back(tgm::Sample{level, level});
  }
  return v;
}

}  // namespace mcheck
