// Output scoreboard: superframe structure, tkeep and recovered payload bits
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <utility>
#include <vector>

#include "axis.h"
#include "stimulus.h"

constexpr int kDataBlocks = 63;

// Bit error rate of a Q-factor 0.5 dB below the one that a measured rate gives, the margin of the
// link tests
inline double margin_rate(double errors, double bits) {
  double rate = std::max(std::max(errors, 0.0) / std::max(bits, 1.0), 1e-12);
  double low = 0.0, high = 10.0;
  for (int step = 0; step < 60; step++) {
    double middle = 0.5 * (low + high);
    if (0.5 * std::erfc(middle / std::sqrt(2.0)) > rate) low = middle; else high = middle;
  }
  double q = 0.5 * (low + high) * std::pow(10.0, -0.5 / 20.0);
  return 0.5 * std::erfc(q / std::sqrt(2.0));
}

// Smallest k with P(Binomial(n, p) > k) at most tail
inline double binomial_quantile(double n, double p, double tail) {
  if (n <= 0 || p <= 0) return 0;
  double pmf = std::exp(n * std::log1p(-p));
  double cdf = pmf;
  double k = 0;
  while (1.0 - cdf > tail && k < n) {
    pmf *= (n - k) / (k + 1) * p / (1 - p);
    cdf += pmf;
    k++;
  }
  return k;
}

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
    keep(beat, static_cast<int>(current_.size()));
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
    segment_++;
  }

  // Every unflagged beat of the run placed against the sent payload. A superframe (the beats from
  // one tlast to the next) with at least kAnchorBits unflagged bits is an anchor when a search of
  // the whole payload finds a sent superframe that its unflagged bits match within 10%. Each
  // unflagged beat of an anchor must carry its block of that superframe. Any other unflagged beat
  // is placed by time: the nearest anchor before it and the nearest after it, in the same stretch
  // between hard resets, each give the sent superframe of its cycle, and the beat must carry its
  // block of one of these or of one on either side. A beat carries its block when at most
  // per_beat_bound of its bits are wrong or zero. The bound is the (tail / beats) quantile of a
  // binomial count at the error rate of the double-precision model worsened by the Q-factor
  // margin of the link tests. Without a settled model it is 0 on a clean channel, and the check
  // cannot run on any other. The modes give the format of each sent superframe where the run
  // changes it.
  void place_unflagged(const std::vector<int>& modes = {}, const std::string& folder = ".") {
    modes_ = modes;
    auto model = read_model((folder + "/model.txt").c_str());
    auto late = read_model((folder + "/model.txt").c_str(), "late_");
    double snr_db = channel_snr_db((folder + "/channel.json").c_str());
    rate_known = true;
    if (model.first > 0 && (model.second <= kSettledRate * model.first ||
                            (awgn_rate(snr_db) > kCleanRate && steady(model, late)))) {
      model_rate = margin_rate(model.second, model.first);
    } else {
      model_rate = 0;
      rate_known = awgn_rate(snr_db) <= kCleanRate;
      if (!rate_known) fprintf(stderr, "scoreboard: no error rate for the per-beat bound (no settled model, no clean channel)\n");
    }

    // Superframes of the run: runs of beats from a tlast or reset to the next tlast
    std::vector<Group> groups;
    for (size_t index = 0; index < kept_.size(); index++) {
      const Kept& beat = kept_[index];
      if (groups.empty() || beat.index == 0 || groups.back().segment != beat.segment ||
          kept_[groups.back().end - 1].last)
        groups.push_back({index, index, beat.segment, -1});
      groups.back().end = index + 1;
    }

    // Anchors by search, the last anchor's superframe moved on by time tried first
    for (Group& group : groups) {
      uint64_t bits = 0;
      for (size_t index = group.begin; index < group.end; index++)
        if (usable(kept_[index])) bits += beat_bits(0);
      if (bits < kAnchorBits) continue;
      int guess = -1;
      for (auto it = &group; it != groups.data(); ) {
        --it;
        if (it->segment != group.segment) break;
        if (it->superframe >= 0) {
          guess = estimate(*it, kept_[group.end - 1]);
          break;
        }
      }
      if (guess >= 0 && guess < stim_.superframes && group_fits(group, guess)) {
        group.superframe = guess;
      } else {
        for (int superframe = 0; superframe < stim_.superframes; superframe++)
          if (group_fits(group, superframe)) {
            group.superframe = superframe;
            break;
          }
      }
      anchors += group.superframe >= 0;
    }

    // The per-beat bound over the unflagged beats of the run
    unflagged = 0;
    for (const Kept& beat : kept_) unflagged += usable(beat);
    double tail = kPlacementTail / std::max<double>(static_cast<double>(unflagged), 1.0);
    per_beat_bound = static_cast<uint64_t>(binomial_quantile(static_cast<double>(beat_bits(0)), model_rate, tail));

    // Every unflagged beat against the candidates of its superframe
    const Group* before = nullptr;
    for (size_t number = 0; number < groups.size(); number++) {
      const Group& group = groups[number];
      if (before && before->segment != group.segment) before = nullptr;
      if (group.superframe >= 0) before = &group;
      const Group* after = nullptr;
      for (size_t next = number + 1; next < groups.size() && groups[next].segment == group.segment; next++)
        if (groups[next].superframe >= 0) {
          after = &groups[next];
          break;
        }
      for (size_t index = group.begin; index < group.end; index++) {
        const Kept& beat = kept_[index];
        if (!usable(beat)) continue;
        if (in_excused(beat.cycle)) {
          excused_beats++;
          continue;
        }
        std::vector<int> candidates;
        if (group.superframe >= 0) {
          candidates.push_back(group.superframe);
        } else {
          for (const Group* anchor : {before, after}) {
            if (!anchor) continue;
            int centre = estimate(*anchor, beat);
            for (int superframe = centre - 1; superframe <= centre + 1; superframe++)
              if (superframe >= 0 && superframe < stim_.superframes &&
                  std::find(candidates.begin(), candidates.end(), superframe) == candidates.end())
                candidates.push_back(superframe);
          }
        }
        if (candidates.empty()) {
          if (unplaced++ < 8)
            fprintf(stderr, "scoreboard: unflagged beat at cycle %lu (block %d) has no anchor to place it by\n",
                    static_cast<unsigned long>(beat.cycle), beat.index + 1);
          continue;
        }
        uint64_t least = ~0ull;
        uint64_t bits = 0;
        int nearest = candidates[0];
        for (int superframe : candidates) {
          uint64_t count = 0;
          uint64_t wrong = beat_errors(beat, superframe, &count);
          if (wrong < least) {
            least = wrong;
            bits = count;
            nearest = superframe;
          }
        }
        miss_probability = std::max(miss_probability, static_cast<double>(candidates.size()) * chance(bits, per_beat_bound));
        placed_bits += bits;
        placed_errors += least;
        if (least <= per_beat_bound) continue;
        if (!strays++) first_stray_cycle = beat.cycle;
        if (strays <= 8)
          fprintf(stderr, "scoreboard: unflagged beat at cycle %lu (block %d) matches no sent block, %lu of %lu bits "
                  "wrong at best (superframe %d of %zu candidates, bound %lu)\n", static_cast<unsigned long>(beat.cycle),
                  beat.index + 1, static_cast<unsigned long>(least), static_cast<unsigned long>(bits), nearest,
                  candidates.size(), static_cast<unsigned long>(per_beat_bound));
      }
    }
    printf("placement: %lu unflagged beats, %lu anchors, bound %lu wrong bits per beat (rate %.2e), chance pass of a "
           "wrong beat at most %.1e\n", static_cast<unsigned long>(unflagged), static_cast<unsigned long>(anchors),
           static_cast<unsigned long>(per_beat_bound), model_rate, miss_probability);
    printf("placement: %lu beats carry no sent block", static_cast<unsigned long>(strays));
    if (strays) printf(" (first at cycle %lu)", static_cast<unsigned long>(first_stray_cycle));
    printf(", %lu not placed, %lu of %lu placed bits wrong", static_cast<unsigned long>(unplaced),
           static_cast<unsigned long>(placed_errors), static_cast<unsigned long>(placed_bits));
    if (!excused.empty()) printf(", %lu excused in %zu windows", static_cast<unsigned long>(excused_beats), excused.size());
    printf("\n");
  }

  // Bits wrong of all placed beats allowed by the model's rate with the margin, three standard
  // deviations and three errors, or none on a clean channel
  double placed_errors_allowed() const {
    if (model_rate <= 0) return 0;
    double bits = static_cast<double>(placed_bits);
    return model_rate * bits + 3.0 * std::sqrt(model_rate * bits) + 3.0;
  }

  static constexpr uint64_t kAnchorBits = 128;
  static constexpr double kPlacementTail = 1e-4;

  // A model reading worse than the first rate has not followed the channel (it has no sequencer)
  // unless its rate held over the record on a noisy channel, and then only up to the second rate.
  // A channel whose AWGN bit error rate is below the third leaves no error in a run.
  static constexpr double kSettledRate = 1e-2;
  static constexpr double kSteadyRate = 5e-2;
  static constexpr double kCleanRate = 1e-9;
  bool rate_known = true;
  uint64_t unflagged = 0;
  uint64_t anchors = 0;
  uint64_t strays = 0;
  uint64_t unplaced = 0;
  // Cycle windows [first, last] whose unflagged beats a test excuses from the placement
  std::vector<std::pair<uint64_t, uint64_t>> excused;
  uint64_t excused_beats = 0;
  uint64_t placed_bits = 0;
  uint64_t placed_errors = 0;
  uint64_t per_beat_bound = 0;
  uint64_t first_stray_cycle = 0;
  double model_rate = 0;
  double miss_probability = 0;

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

  struct Kept {
    uint64_t cycle;
    bool user;
    bool last;
    int index;
    int segment;
    size_t offset;
  };

  struct Group {
    size_t begin;
    size_t end;
    int segment;
    int superframe;
  };

  void keep(const Beat& beat, int index) {
    if (!data_bytes_) data_bytes_ = beat.data.size();
    kept_.push_back({beat.cycle, beat.user, beat.last, index, segment_, kept_data_.size()});
    kept_data_.insert(kept_data_.end(), beat.data.begin(), beat.data.end());
    kept_data_.resize(kept_.back().offset + data_bytes_);
  }

  bool usable(const Kept& beat) const { return !beat.user && beat.index < kDataBlocks; }
  bool in_excused(uint64_t cycle) const {
    for (const auto& window : excused)
      if (cycle >= window.first && cycle <= window.second) return true;
    return false;
  }

  int bits_of(int superframe) const {
    if (modes_.empty() || superframe < 0 || superframe >= static_cast<int>(modes_.size())) return stim_.bits_per_symbol;
    return modes_[superframe] ? 4 : 2;
  }

  uint64_t beat_bits(int superframe) const { return static_cast<uint64_t>(nsym_ - 1) * 2 * bits_of(superframe); }

  // Counted bits and bit errors of the model, over its record or with a prefix over its later half
  static std::pair<double, double> read_model(const char* path, const std::string& prefix = "") {
    double bits = 0, errors = 0;
    FILE* file = fopen(path, "r");
    if (!file) return {0, 0};
    char key[64];
    double value;
    while (fscanf(file, "%63s %lf", key, &value) == 2) {
      if (std::string(key) == prefix + "bits") bits = value;
      if (std::string(key) == prefix + "bit_errors") errors = value;
    }
    fclose(file);
    return {bits, errors};
  }

  // The model's rate held over its record: at most kSteadyRate, and the earlier and later halves
  // within five standard deviations of a binomial count at the whole record's rate, doubled
  // because the errors of a noisy channel come in bursts. A model that lost the link part way
  // reads about 0.5 over the rest and fails this.
  static bool steady(const std::pair<double, double>& whole, const std::pair<double, double>& late) {
    double early_bits = whole.first - late.first;
    double early_errors = whole.second - late.second;
    if (late.first <= 0 || early_bits <= 0 || early_errors < 0) return false;
    double rate = whole.second / whole.first;
    if (rate > kSteadyRate) return false;
    double spread = std::sqrt(rate * (1 - rate) * (1 / early_bits + 1 / late.first));
    return std::fabs(early_errors / early_bits - late.second / late.first) <= 2 * 5 * spread;
  }

  static double channel_snr_db(const char* path) {
    FILE* file = fopen(path, "r");
    if (!file) return std::nan("");
    std::string text;
    char chunk[4096];
    size_t count;
    while ((count = fread(chunk, 1, sizeof(chunk), file)) > 0) text.append(chunk, count);
    fclose(file);
    size_t at = text.find("\"snr_db\"");
    if (at == std::string::npos || (at = text.find(':', at)) == std::string::npos) return std::nan("");
    return std::strtod(text.c_str() + at + 1, nullptr);
  }

  // Bit error rate of Gray-mapped QPSK or 16QAM on AWGN at an SNR per symbol, 1 where unknown
  double awgn_rate(double snr_db) const {
    if (std::isnan(snr_db)) return 1;
    double snr = std::pow(10.0, snr_db / 10);
    if (stim_.bits_per_symbol == 4) return 0.375 * std::erfc(std::sqrt(snr / 10));
    return 0.5 * std::erfc(std::sqrt(snr / 2));
  }

  // Wrong or zero LLRs of a kept beat against its block of a sent superframe
  uint64_t beat_errors(const Kept& beat, int superframe, uint64_t* bits) const {
    const uint8_t* data = &kept_data_[beat.offset];
    uint64_t errors = 0;
    for (int symbol = 0; symbol < nsym_ - 1; symbol++) {
      for (int pol = 0; pol < 2; pol++) {
        int field = data[symbol * 4 + pol * 2] | (data[symbol * 4 + pol * 2 + 1] << 8);
        uint8_t sent = stim_.payload_bits(superframe, beat.index * (nsym_ - 1) + symbol, pol);
        for (int bit = 0; bit < bits_of(superframe); bit++) {
          int nibble = (field >> (4 * bit)) & 0xF;
          int value = nibble >= 8 ? nibble - 16 : nibble;
          if (value == 0 || (value < 0) != (((sent >> bit) & 1) != 0)) errors++;
          (*bits)++;
        }
      }
    }
    return errors;
  }

  // Unflagged bits of a superframe within 10% of a sent one, given up early once past it
  bool group_fits(const Group& group, int superframe) const {
    uint64_t total = 0;
    for (size_t index = group.begin; index < group.end; index++)
      if (usable(kept_[index])) total += beat_bits(superframe);
    uint64_t errors = 0;
    uint64_t bits = 0;
    for (size_t index = group.begin; index < group.end && errors * 10 <= total; index++)
      if (usable(kept_[index])) errors += beat_errors(kept_[index], superframe, &bits);
    return total && errors * 10 <= total;
  }

  // Sent superframe of a beat from an anchor, one block per ADC vector and 1,023 vectors in 1,024
  // cycles
  int estimate(const Group& anchor, const Kept& beat) const {
    const Kept& reference = kept_[anchor.end - 1];
    double blocks = (static_cast<double>(beat.cycle) - static_cast<double>(reference.cycle)) * 1023.0 / 1024.0 -
                    (beat.index - reference.index);
    return anchor.superframe + static_cast<int>(std::lround(blocks / (kDataBlocks + 1)));
  }

  // Chance that n random bits fall within k of a given block
  static double chance(uint64_t n, uint64_t k) {
    double sum = 0;
    double term = std::pow(0.5, static_cast<double>(n));
    for (uint64_t i = 0; i <= k && i <= n; i++) {
      sum += term;
      term *= static_cast<double>(n - i) / static_cast<double>(i + 1);
    }
    return sum;
  }

  const Stimulus& stim_;
  int nsym_;
  int segment_ = 0;
  size_t data_bytes_ = 0;
  std::vector<Kept> kept_;
  std::vector<uint8_t> kept_data_;
  std::vector<int> modes_;
  int expected_ = -1;
  int reports_ = 0;
  static constexpr int kListed = 64;
  int listed_ = 0;
  std::vector<Beat> current_;
};
