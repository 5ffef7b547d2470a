// Output scoreboard: superframe structure, tkeep and recovered payload bits
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "axis.h"
#include "stimulus.h"

constexpr int kDataBlocks = 63;

class Scoreboard {
 public:
  explicit Scoreboard(const Stimulus& stim) : stim_(stim), nsym_(stim.ns / 2) {}

  void on_beat(const Beat& beat) {
    beats++;
    if (first_beat_cycle == 0) first_beat_cycle = beat.cycle;
    if (beat.user) {
      suspect_beats++;
      if (suspect_cycles.size() < 12) suspect_cycles.push_back(beat.cycle);
    }
    check_keep(beat);
    current_.push_back(beat);
    if (beat.last) {
      finish(current_);
      current_.clear();
    } else if (static_cast<int>(current_.size()) > kDataBlocks) {
      report("superframe of more than 63 beats without tlast", beat.cycle);
      structure_errors++;
      current_.clear();
    }
  }

  // A hard reset ends the open superframe without a closing beat
  void flush() {
    current_.clear();
    expected_ = -1;
  }

  void print() const {
    printf("scoreboard: %lu beats, %lu suspect, %lu complete superframes, %lu cut, %lu unaligned\n",
           static_cast<unsigned long>(beats), static_cast<unsigned long>(suspect_beats),
           static_cast<unsigned long>(complete), static_cast<unsigned long>(cut), static_cast<unsigned long>(unaligned));
    if (!suspect_cycles.empty()) {
      printf("scoreboard: suspect beats at cycles");
      for (uint64_t cycle : suspect_cycles) printf(" %lu", static_cast<unsigned long>(cycle));
      printf("%s\n", suspect_beats > suspect_cycles.size() ? " ..." : "");
    }
    printf("scoreboard: %lu superframes found again by a full search after a gap, %lu all suspect\n",
           static_cast<unsigned long>(realigned), static_cast<unsigned long>(erased));
    printf("scoreboard: %lu bits checked, %lu errors (%lu zero LLRs), %lu structure errors, %lu keep errors\n",
           static_cast<unsigned long>(bits_checked), static_cast<unsigned long>(bit_errors),
           static_cast<unsigned long>(zero_llrs), static_cast<unsigned long>(structure_errors),
           static_cast<unsigned long>(keep_errors));
    printf("scoreboard: %lu unflagged blocks a quadrant off, %lu with half their symbols turned alike, %lu with more "
           "than a quarter of their bits wrong\n", static_cast<unsigned long>(rotated_blocks),
           static_cast<unsigned long>(partly_turned_blocks), static_cast<unsigned long>(damaged_blocks));
    if (!rotated_cycles.empty()) {
      printf("scoreboard: blocks a quadrant off at cycles");
      for (uint64_t cycle : rotated_cycles) printf(" %lu", static_cast<unsigned long>(cycle));
      printf("%s\n", rotated_blocks > rotated_cycles.size() ? " ..." : "");
    }
  }

  uint64_t beats = 0;
  uint64_t suspect_beats = 0;
  uint64_t complete = 0;
  uint64_t cut = 0;
  uint64_t unaligned = 0;
  uint64_t bits_checked = 0;
  uint64_t bit_errors = 0;
  uint64_t zero_llrs = 0;
  uint64_t structure_errors = 0;
  uint64_t keep_errors = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t first_clean_superframe_cycle = 0;
  uint64_t realigned = 0;
  uint64_t erased = 0;
  uint64_t rotated_blocks = 0;
  uint64_t damaged_blocks = 0;
  uint64_t partly_turned_blocks = 0;
  std::vector<uint64_t> suspect_cycles;
  std::vector<uint64_t> rotated_cycles;

 private:
  void report(const char* what, uint64_t cycle) {
    if (reports_++ < 20) fprintf(stderr, "scoreboard: %s at cycle %lu\n", what, static_cast<unsigned long>(cycle));
  }

  void check_keep(const Beat& beat) {
    bool error = false;
    for (size_t byte = 0; byte < beat.keep.size(); byte++) {
      bool kept = stim_.mode == 1 || (byte % 2 == 0);
      if (beat.keep[byte] != kept) error = true;
      if (!kept && beat.data[byte] != 0) error = true;
    }
    if (error) {
      keep_errors++;
      report("tkeep or unkept byte wrong", beat.cycle);
    }
  }

  static int llr(const Beat& beat, int symbol, int pol, int bit) {
    int field = beat.data[symbol * 4 + pol * 2] | (beat.data[symbol * 4 + pol * 2 + 1] << 8);
    int nibble = (field >> (4 * bit)) & 0xF;
    return nibble >= 8 ? nibble - 16 : nibble;
  }

  // Errors of the given beats against one transmitted superframe
  uint64_t count_errors(const std::vector<Beat>& beats, int data_beats, int superframe, bool skip_suspect,
                        uint64_t* bits, uint64_t* zeros) const {
    uint64_t errors = 0;
    for (int block = 0; block < data_beats; block++) {
      const Beat& beat = beats[block];
      if (skip_suspect && beat.user) continue;
      for (int symbol = 0; symbol < nsym_ - 1; symbol++) {
        for (int pol = 0; pol < 2; pol++) {
          uint8_t sent = stim_.payload_bits(superframe, block * (nsym_ - 1) + symbol, pol);
          for (int bit = 0; bit < stim_.bits_per_symbol; bit++) {
            int value = llr(beat, symbol, pol, bit);
            int decided = value < 0 ? 1 : 0;
            if (value == 0 && zeros) (*zeros)++;
            if (value == 0 || decided != ((sent >> bit) & 1)) errors++;
            if (bits) (*bits)++;
          }
        }
      }
    }
    return errors;
  }

  // Payload bits of a symbol turned by a quarter (times j): I' = -Q and Q' = I
  int quarter_turn(int bits) const {
    if (stim_.mode == 1) {
      return ((~bits >> 2) & 1) | (((bits >> 3) & 1) << 1) | ((bits & 1) << 2) | (((bits >> 1) & 1) << 3);
    }
    return ((~bits >> 1) & 1) | ((bits & 1) << 1);
  }

  // Unflagged blocks of one polarization decided a quarter, a half or three quarters turned. A
  // block counts when at least three quarters of its data symbols decide exactly as one turned
  // copy of the sent symbols. We compare whole symbols rather than quadrants, because a phase
  // error short of 45 degrees moves the 16QAM points next to an axis into the next quadrant but
  // not onto the turned copy. Blocks with at least half of their symbols turned alike are counted
  // apart, since at NS = 8 two symbols of three can turn together in a phase excursion between
  // two pilots.
  void count_rotated(const std::vector<Beat>& beats, int data_beats, int superframe) {
    int data_bits = (nsym_ - 1) * stim_.bits_per_symbol;
    for (int block = 0; block < data_beats; block++) {
      const Beat& beat = beats[block];
      if (beat.user) continue;
      for (int pol = 0; pol < 2; pol++) {
        int turned[4] = {0, 0, 0, 0};
        int wrong_bits = 0;
        for (int symbol = 0; symbol < nsym_ - 1; symbol++) {
          int sent = stim_.payload_bits(superframe, block * (nsym_ - 1) + symbol, pol);
          int decided = 0;
          for (int bit = 0; bit < stim_.bits_per_symbol; bit++) {
            int value = llr(beat, symbol, pol, bit);
            decided |= (value < 0 ? 1 : 0) << bit;
            if (value == 0 || ((value < 0 ? 1 : 0) != ((sent >> bit) & 1))) wrong_bits++;
          }
          for (int turns = 0; turns < 4; turns++, sent = quarter_turn(sent)) {
            if (decided == sent) turned[turns]++;
          }
        }
        if (4 * wrong_bits > data_bits) damaged_blocks++;
        int most = std::max(turned[1], std::max(turned[2], turned[3]));
        if (most > turned[0] && 2 * most >= nsym_ - 1) partly_turned_blocks++;
        if (4 * most >= 3 * (nsym_ - 1)) {
          rotated_blocks++;
          if (rotated_cycles.size() < 12) rotated_cycles.push_back(beat.cycle);
          if (reports_++ < 20)
            fprintf(stderr, "scoreboard: unflagged block %d of %s a quadrant off at cycle %lu (symbols as sent %d, "
                    "turned by 1, 2, 3 quarters %d %d %d)\n", block + 1, pol ? "Y" : "X",
                    static_cast<unsigned long>(beat.cycle), turned[0], turned[1], turned[2], turned[3]);
        }
      }
    }
  }

  int match(const std::vector<Beat>& beats, int data_beats, int first, int last, uint64_t* best_errors,
            uint64_t* total) const {
    int best = -1;
    for (int candidate = first; candidate <= last; candidate++) {
      uint64_t bits = 0;
      uint64_t errors = count_errors(beats, data_beats, candidate, true, &bits, nullptr);
      if (best < 0 || errors < *best_errors) {
        best = candidate;
        *best_errors = errors;
        *total = bits;
      }
    }
    return best;
  }

  void finish(const std::vector<Beat>& beats) {
    int count = static_cast<int>(beats.size());
    int data_beats = count;
    if (count < kDataBlocks) {
      if (!beats.back().user) {
        report("short superframe closed without the suspect flag", beats.back().cycle);
        structure_errors++;
      }
      cut++;
      data_beats = count - 1;
    } else {
      complete++;
    }
    if (data_beats <= 0) return;

    // A superframe of suspect beats only is an erasure and carries nothing to align to
    bool any_clean = false;
    for (int block = 0; block < data_beats; block++) any_clean = any_clean || !beats[block].user;
    if (!any_clean) {
      erased++;
      return;
    }

    // Transmitted superframe: a window after the last match, else a full search
    uint64_t best_errors = 0;
    uint64_t total = 0;
    int best = match(beats, data_beats, expected_ < 0 ? 0 : std::max(0, expected_ - 1),
                     expected_ < 0 ? stim_.superframes - 1 : std::min(stim_.superframes - 1, expected_ + 3), &best_errors,
                     &total);
    if (expected_ >= 0 && (best < 0 || best_errors * 10 > total)) {
      best = match(beats, data_beats, 0, stim_.superframes - 1, &best_errors, &total);
      if (best >= 0 && best_errors * 10 <= total) realigned++;
    }
    if (best < 0 || best_errors * 10 > total) {
      unaligned++;
      if (reports_ < 20) {
        fprintf(stderr, "scoreboard: superframe of %d beats ending at cycle %lu matches no transmitted one, best %lu of %lu unflagged bits wrong\n",
                count, static_cast<unsigned long>(beats.back().cycle), static_cast<unsigned long>(best_errors),
                static_cast<unsigned long>(total));
        reports_++;
      }
      expected_ = -1;
      return;
    }
    expected_ = best + 1;
    if (count == kDataBlocks && first_clean_superframe_cycle == 0) first_clean_superframe_cycle = beats.back().cycle;
    uint64_t errors = count_errors(beats, data_beats, best, true, &bits_checked, &zero_llrs);
    count_rotated(beats, data_beats, best);
    bit_errors += errors;
    if (errors) {
      report("payload bit errors in a superframe", beats.back().cycle);
      list_errors(beats, data_beats, best);
    }
  }

  // Each wrong or zero LLR of an unflagged beat, with the beat's cycle and its place in the beat
  void list_errors(const std::vector<Beat>& beats, int data_beats, int superframe) {
    for (int block = 0; block < data_beats; block++) {
      const Beat& beat = beats[block];
      if (beat.user) continue;
      for (int symbol = 0; symbol < nsym_ - 1; symbol++) {
        for (int pol = 0; pol < 2; pol++) {
          uint8_t sent = stim_.payload_bits(superframe, block * (nsym_ - 1) + symbol, pol);
          for (int bit = 0; bit < stim_.bits_per_symbol; bit++) {
            int value = llr(beat, symbol, pol, bit);
            int decided = value < 0 ? 1 : 0;
            if (value != 0 && decided == ((sent >> bit) & 1)) continue;
            if (listed_++ >= kListed) return;
            fprintf(stderr, "scoreboard: %s LLR at cycle %lu, superframe %d, beat %d (block %d), data symbol %d "
                    "(lane %d), %s, b%d = %d, sent %d\n", value == 0 ? "zero" : "wrong",
                    static_cast<unsigned long>(beat.cycle), superframe, block, block + 1, symbol, symbol + 1,
                    pol ? "Y" : "X", bit, value, (sent >> bit) & 1);
          }
        }
      }
    }
  }

  const Stimulus& stim_;
  int nsym_;
  int expected_ = -1;
  int reports_ = 0;
  static constexpr int kListed = 64;
  int listed_ = 0;
  std::vector<Beat> current_;
};
