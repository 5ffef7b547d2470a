// CD equalizer: overlap-save blocks, fixed-point FFT/IFFT, coefficient banks and spectrum sums
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tg_model.h"

namespace tgm {

struct Wide {
  int64_t r = 0;
  int64_t i = 0;
};

// Transform of one block, bins in storage order q = c*P + p
class CdcTransform {
 public:
  explicit CdcTransform(int ns);

  int points() const { return n_; }
  int lanes() const { return p_; }
  int log2_points() const { return log2_n_; }
  int bin_shift() const { return bin_shift_; }
  int bin_width() const { return bin_width_; }

  int bin_at(int position) const { return bin_of_position_[position]; }
  int position_of(int bin) const { return position_of_bin_[bin]; }

  // Unrounded bins X
  std::vector<Wide> forward(const std::vector<Wide>& samples) const;
  // Rounded bins Xb
  std::vector<Wide> round_bins(const std::vector<Wide>& bins) const;
  // Coefficient product Y per storage position, coefficients in natural bin order
  std::vector<Wide> weight(const std::vector<Wide>& rounded, const std::vector<Wide>& coefficients,
                           bool* saturated = nullptr) const;
  // Inverse and output rounding, natural sample order
  std::vector<Sample> inverse(const std::vector<Wide>& weighted) const;

  static Wide twiddle_value(int length, int exponent);
  static Wide twiddle_multiply(const Wide& a, const Wide& w);

 private:
  int ns_;
  int n_;
  int p_;
  int log2_n_;
  int log2_p_;
  int stages_;
  std::vector<int> radix_;
  int bin_shift_;
  int bin_width_;
  std::vector<int> bin_of_position_;
  std::vector<int> position_of_bin_;

  void cycle_forward(std::vector<Wide>& v) const;
  void cycle_inverse(std::vector<Wide>& v) const;
};

struct CdcCycleInput {
  bool reset = false;
  bool csr_reset = false;
  bool valid = false;
  bool suspect = false;
  Vector x;
  Vector y;
  int coef_addr = 0;
  bool coef_write = false;
  uint32_t coef_data = 0;
  bool swap_req = false;
  int spec_lo = 0;
  int spec_hi = 0;
};

struct CdcCycleOutput {
  bool valid = false;
  bool suspect = false;
  bool defined = false;  // data is comparable
  Vector x;
  Vector y;
  long vector = 0;       // equalized vector index
  bool spec_valid = false;
  bool spec_defined = false;
  uint32_t spec_pos = 0;
  uint32_t spec_neg = 0;
  bool swap_pending = false;
  bool active_bank = false;
  uint32_t coef_rd_data = 0;
  bool parity_err = false;
  int parity_index = 0;
};

class CdcModel {
 public:
  explicit CdcModel(int ns);

  CdcCycleOutput cycle(const CdcCycleInput& in);

  int latency() const { return latency_; }
  const CdcTransform& transform() const { return transform_; }
  // Bank used by each computed block
  const std::map<long, int>& block_banks() const { return block_bank_; }
  long saturated_blocks() const { return saturated_blocks_; }
  // Flip one of the 29 stored bits at a storage position of a bank
  void flip_stored_bit(int bank, int position, int bit);

 private:
  struct Event {
    enum Kind { output, boundary, spectrum, parity } kind;
    long index;
  };

  struct BlockResult {
    Vector x[6];
    Vector y[6];
    bool suspect = false;
    bool defined = false;
    uint32_t spec_pos = 0;
    uint32_t spec_neg = 0;
    bool parity_error = false;
    int parity_index = 0;
  };

  int ns_;
  CdcTransform transform_;
  int stages_;
  int latency_;
  long cycle_ = 0;
  long count_ = 0;

  std::vector<uint32_t> bank_[2];
  bool active_ = false;
  bool pending_ = false;
  uint32_t read_data_ = 0;
  int spec_lo_ = 0;
  int spec_hi_ = 0;

  std::map<long, Vector> history_x_;
  std::map<long, Vector> history_y_;
  std::map<long, bool> history_suspect_;
  std::map<long, BlockResult> blocks_;
  std::map<long, int> block_bank_;
  std::multimap<long, Event> events_;
  uint32_t spec_pos_ = 0;
  uint32_t spec_neg_ = 0;
  bool spec_defined_ = false;
  int parity_index_ = 0;
  long saturated_blocks_ = 0;

  void compute_block(long block, int bank);
};

}  // namespace tgm
