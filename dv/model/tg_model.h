// Common types and fixed-point helpers for the bit-true model
#pragma once

#include <cstdint>
#include <cstddef>
#include <vector>

namespace tgm {

constexpr int kDataWidth = 12;
constexpr int kTapWidth = 14;
constexpr int kLlrWidth = 4;
constexpr int kPhaseWidth = 16;
constexpr int kBlocks = 64;
constexpr int kLfsrWidth = 15;
constexpr uint32_t kSeedX = 0x02E3;
constexpr uint32_t kSeedY = 0x0FBB;
constexpr int kQpskLevel = 512;
constexpr int kQam16Inner = 229;
constexpr int kQam16Outer = 687;

enum class Mode { qpsk = 0, qam16 = 1 };

// Complex sample, each part held sign-extended
struct Sample {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Sample& other) const { return i == other.i && q == other.q; }
  bool operator!=(const Sample& other) const { return !(*this == other); }
};

using Vector = std::vector<Sample>;

struct PolVector {
  Vector x;
  Vector y;
};

// Bit helpers
inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  value &= mask;
  if (width < 64 && (value >> (width - 1)) & 1) value |= ~mask;
  return static_cast<int64_t>(value);
}

inline int64_t saturate(int64_t value, int width) {
  int64_t hi = (int64_t(1) << (width - 1)) - 1;
  int64_t lo = -(int64_t(1) << (width - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

inline bool saturates(int64_t value, int width) {
  return saturate(value, width) != value;
}

inline int64_t saturate_symmetric(int64_t value, int64_t limit) {
  return value > limit ? limit : (value < -limit ? -limit : value);
}

// Arithmetic shift right with round half up (add half, then floor)
inline int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value << (-shift);
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

// Arithmetic shift right, floor
inline int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value << (-shift);
  return value >> shift;
}

// Arithmetic shift right with round half to even
inline int64_t round_shift_even(int64_t value, int shift) {
  if (shift <= 0) return value << (-shift);
  int64_t floor = value >> shift;
  int64_t rem = value - (floor << shift);
  int64_t half = int64_t(1) << (shift - 1);
  if (rem > half || (rem == half && (floor & 1))) floor += 1;
  return floor;
}

inline uint32_t pack_sample(const Sample& s) {
  return (static_cast<uint32_t>(s.i) & 0xFFF) | ((static_cast<uint32_t>(s.q) & 0xFFF) << 12);
}

inline Sample unpack_sample(uint32_t word) {
  Sample s;
  s.i = static_cast<int32_t>(sign_extend(word & 0xFFF, 12));
  s.q = static_cast<int32_t>(sign_extend((word >> 12) & 0xFFF, 12));
  return s;
}

inline Sample saturate_sample(int64_t i, int64_t q, int width = kDataWidth) {
  Sample s;
  s.i = static_cast<int32_t>(saturate(i, width));
  s.q = static_cast<int32_t>(saturate(q, width));
  return s;
}

// Wide little-endian bit field, as carried on a port
class Bits {
 public:
  Bits() = default;
  explicit Bits(int width) : width_(width), words_((width + 31) / 32, 0u) {}

  int width() const { return width_; }
  size_t word_count() const { return words_.size(); }
  uint32_t word(size_t index) const { return index < words_.size() ? words_[index] : 0u; }
  void set_word(size_t index, uint32_t value) {
    if (index < words_.size()) words_[index] = value;
  }

  uint64_t get(int lo, int width) const {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
      int pos = lo + b;
      if (pos >= width_) break;
      value |= uint64_t((words_[pos >> 5] >> (pos & 31)) & 1u) << b;
    }
    return value;
  }

  void set(int lo, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) {
      int pos = lo + b;
      if (pos >= width_) break;
      uint32_t bit = 1u << (pos & 31);
      if ((value >> b) & 1) words_[pos >> 5] |= bit;
      else words_[pos >> 5] &= ~bit;
    }
  }

  bool operator==(const Bits& other) const { return width_ == other.width_ && words_ == other.words_; }
  bool operator!=(const Bits& other) const { return !(*this == other); }

 private:
  int width_ = 0;
  std::vector<uint32_t> words_;
};

inline Bits pack_vector(const Vector& v) {
  Bits bits(static_cast<int>(v.size()) * 24);
  for (size_t k = 0; k < v.size(); ++k) bits.set(static_cast<int>(k) * 24, 24, pack_sample(v[k]));
  return bits;
}

inline Vector unpack_vector(const Bits& bits, int lanes) {
  Vector v(lanes);
  for (int k = 0; k < lanes; ++k) v[k] = unpack_sample(static_cast<uint32_t>(bits.get(k * 24, 24)));
  return v;
}

}  // namespace tgm
