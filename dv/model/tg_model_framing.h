// Superframe layout, training LFSR and reference symbols
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "tg_model.h"

namespace tgm {

// x^15 + x^14 + 1, shifting left, new bit in at the bottom
class Lfsr {
 public:
  explicit Lfsr(uint32_t seed) : state_(seed & 0x7FFF) {}
  int next() {
    int bit = ((state_ >> 14) ^ (state_ >> 13)) & 1;
    state_ = ((state_ << 1) | static_cast<uint32_t>(bit)) & 0x7FFF;
    return bit;
  }
  uint32_t state() const { return state_; }

 private:
  uint32_t state_;
};

inline Sample qpsk_symbol(int b0, int b1, int level = kQpskLevel) {
  return Sample{b0 ? -level : level, b1 ? -level : level};
}

// Quadrant of a QPSK reference as {b1, b0}
inline int qpsk_bits(const Sample& s) {
  return ((s.q < 0) << 1) | (s.i < 0);
}

// Known bits of one superframe per polarization (0 = X, 1 = Y)
class FrameReference {
 public:
  explicit FrameReference(int ns);

  int nsym() const { return nsym_; }
  // Bit j (0 or 1) of header symbol m
  int header_bit(int pol, int symbol, int j) const { return header_[pol][2 * symbol + j]; }
  // Bit j of the pilot that opens block (1..63)
  int pilot_bit(int pol, int block, int j) const { return pilot_[pol][2 * (block - 1) + j]; }
  Sample header_symbol(int pol, int symbol) const {
    return qpsk_symbol(header_bit(pol, symbol, 0), header_bit(pol, symbol, 1));
  }
  Sample pilot_symbol(int pol, int block) const {
    return qpsk_symbol(pilot_bit(pol, block, 0), pilot_bit(pol, block, 1));
  }
  // Two-bit reference {b1, b0} for a header or pilot symbol
  int header_ref(int pol, int symbol) const {
    return (header_bit(pol, symbol, 1) << 1) | header_bit(pol, symbol, 0);
  }
  int pilot_ref(int pol, int block) const {
    return (pilot_bit(pol, block, 1) << 1) | pilot_bit(pol, block, 0);
  }

 private:
  int nsym_;
  std::array<std::vector<uint8_t>, 2> header_;
  std::array<std::vector<uint8_t>, 2> pilot_;
};

// Symbol-rate transmit stream with framing, for stimulus
struct TxSymbol {
  Sample value;
  std::array<uint8_t, 4> bits{};
  bool header = false;
  bool pilot = false;
  int block = 0;
  int index = 0;
};

// Gray 16QAM level: b0 and b1 give I, b2 and b3 give Q, a set second bit is the inner level
int qam16_level(int sign_bit, int inner_bit);
Sample qam16_symbol(const std::array<uint8_t, 4>& bits);

class Framer {
 public:
  Framer(int ns, Mode mode, uint64_t seed);
  // Next NSYM symbols for X and Y, one block
  void next_block(std::vector<TxSymbol>& x, std::vector<TxSymbol>& y);
  int block() const { return block_; }
  const FrameReference& reference() const { return reference_; }

 private:
  int nsym_;
  Mode mode_;
  uint64_t rng_;
  int block_ = 0;
  FrameReference reference_;
  uint32_t random_bits();
};

}  // namespace tgm
