#include "tg_model_framing.h"

namespace tgm {

FrameReference::FrameReference(int ns) : nsym_(ns / 2) {
  const uint32_t seeds[2] = {kSeedX, kSeedY};
  for (int pol = 0; pol < 2; ++pol) {
    Lfsr lfsr(seeds[pol]);
    header_[pol].resize(2 * nsym_);
    for (auto& bit : header_[pol]) bit = static_cast<uint8_t>(lfsr.next());
    pilot_[pol].resize(2 * (kBlocks - 1));
    for (auto& bit : pilot_[pol]) bit = static_cast<uint8_t>(lfsr.next());
  }
}

int qam16_level(int sign_bit, int inner_bit) {
  int magnitude = inner_bit ? kQam16Inner : kQam16Outer;
  return sign_bit ? -magnitude : magnitude;
}

Sample qam16_symbol(const std::array<uint8_t, 4>& bits) {
  return Sample{qam16_level(bits[0], bits[1]), qam16_level(bits[2], bits[3])};
}

Framer::Framer(int ns, Mode mode, uint64_t seed)
    : nsym_(ns / 2), mode_(mode), rng_(seed * 0x9E3779B97F4A7C15ull + 1), reference_(ns) {}

uint32_t Framer::random_bits() {
  rng_ ^= rng_ << 13;
  rng_ ^= rng_ >> 7;
  rng_ ^= rng_ << 17;
  return static_cast<uint32_t>(rng_ >> 16);
}

void Framer::next_block(std::vector<TxSymbol>& x, std::vector<TxSymbol>& y) {
  std::vector<TxSymbol>* out[2] = {&x, &y};
  for (int pol = 0; pol < 2; ++pol) {
    auto& v = *out[pol];
    v.assign(nsym_, TxSymbol{});
    for (int m = 0; m < nsym_; ++m) {
      TxSymbol& s = v[m];
      s.block = block_;
      s.index = m;
      if (block_ == 0) {
        s.header = true;
        s.bits[0] = static_cast<uint8_t>(reference_.header_bit(pol, m, 0));
        s.bits[1] = static_cast<uint8_t>(reference_.header_bit(pol, m, 1));
        s.value = qpsk_symbol(s.bits[0], s.bits[1]);
      } else if (m == 0) {
        s.pilot = true;
        s.bits[0] = static_cast<uint8_t>(reference_.pilot_bit(pol, block_, 0));
        s.bits[1] = static_cast<uint8_t>(reference_.pilot_bit(pol, block_, 1));
        s.value = qpsk_symbol(s.bits[0], s.bits[1]);
      } else {
        uint32_t r = random_bits();
        for (int j = 0; j < 4; ++j) s.bits[j] = static_cast<uint8_t>((r >> j) & 1);
        if (mode_ == Mode::qpsk) {
          s.bits[2] = s.bits[3] = 0;
          s.value = qpsk_symbol(s.bits[0], s.bits[1]);
        } else {
          s.value = qam16_symbol(s.bits);
        }
      }
    }
  }
  block_ = (block_ + 1) % kBlocks;
}

}  // namespace tgm
