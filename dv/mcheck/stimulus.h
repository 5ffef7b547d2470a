// Symbol-domain stimulus: framed streams cut into vectors, with simple channel faults
#pragma once

#include <deque>
#include <random>
#include <vector>

#include "tg_model.h"
#include "tg_model_framing.h"

namespace mcheck {

inline tgm::Sample rotate_quadrant(const tgm::Sample& s, int quadrant) {
  tgm::Sample r = s;
  for (int k = 0; k < (quadrant & 3); ++k) r = tgm::Sample{-r.q, r.i};
  return r;
}

inline tgm::Sample conjugate(const tgm::Sample& s) { return tgm::Sample{s.i, -s.q}; }

struct SymbolChannel {
  int lane_offset = 0;     // lane of the first header symbol
  bool swap = false;
  bool conjugate = false;
  int quadrant[2] = {0, 0};
  int noise = 0;           // peak uniform noise per component
};

// Framed symbol stream, cut into NSYM-lane vectors at a lane offset
class SymbolSource {
 public:
  SymbolSource(int ns, tgm::Mode mode, uint64_t seed, const SymbolChannel& channel)
      : nsym_(ns / 2), framer_(ns, mode, seed), channel_(channel), rng_(seed ^ 0x5A5A) {
    // Leading partial block so the header starts at the chosen lane
    for (int k = 0; k < channel_.lane_offset; ++k) {
      pending_[0].push_back(random_qpsk());
      pending_[1].push_back(random_qpsk());
    }
  }

  SymbolChannel& channel() { return channel_; }
  const tgm::FrameReference& reference() const { return framer_.reference(); }

  // Next vector as seen after the channel
  tgm::PolVector next() {
    while (static_cast<int>(pending_[0].size()) < nsym_) refill();
    tgm::PolVector out;
    out.x.resize(nsym_);
    out.y.resize(nsym_);
    for (int k = 0; k < nsym_; ++k) {
      tgm::Sample sx = pending_[0].front();
      tgm::Sample sy = pending_[1].front();
      pending_[0].pop_front();
      pending_[1].pop_front();
      if (channel_.swap) std::swap(sx, sy);
      if (channel_.conjugate) {
        sx = conjugate(sx);
        sy = conjugate(sy);
      }
      out.x[k] = add_noise(rotate_quadrant(sx, channel_.quadrant[0]));
      out.y[k] = add_noise(rotate_quadrant(sy, channel_.quadrant[1]));
    }
    return out;
  }

 private:
  int nsym_;
  tgm::Framer framer_;
  SymbolChannel channel_;
  std::mt19937_64 rng_;
  std::deque<tgm::Sample> pending_[2];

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
    for (auto& s : x) pending_[0].push_back(s.value);
    for (auto& s : y) pending_[1].push_back(s.value);
  }
};

}  // namespace mcheck
