// Framing tests: the symbol stream moved under frame lock, a payload that mimics the X header, pilot bit errors
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "tests_link.h"
#include "tests_recovery.h"

namespace framing_checks {

using recovery::BeatRecord;
using recovery::Link;

// 64 vectors and at most one idle cycle
constexpr uint64_t kSuperframeCycles = 65;

// From the ADC to tg_frm at NS = 8 by the unit specifications: tg_ingress 8 cycles, the
// pre-rotator 5, tg_cdc 6 vectors and 28 cycles, tg_tr 13 vectors and its re-packer fill of up to
// 3 vectors, tg_mimo 5 vectors and 2 cycles, tg_foe 4 and tg_cpr 32, about 106 cycles
constexpr uint64_t kChainCycles = 128;

inline uint32_t field(uint32_t word, int shift) { return (word >> shift) & 0xFu; }

// Once the moved stream reaches tg_frm, the next header check misses within one superframe and
// the frame is lost after cfg_loss_misses checks. The cleared hunt then needs cfg_lock_hits
// headers one superframe apart, and we allow that twice over, because at NS = 8 a random symbol
// next to the X header matches it on one superframe in four and can restart the count. Each
// decision comes D = 3 + log2(4 NSYM) vectors after its vector, and STATUS is sampled every few
// cycles.
inline uint64_t relock_bound(int nsym, uint32_t frm_cfg) {
  uint64_t hits = std::max<uint32_t>(field(frm_cfg, TG_FRM_CFG_LOCK_HITS_SHIFT), 1);
  uint64_t misses = std::max<uint32_t>(field(frm_cfg, TG_FRM_CFG_LOSS_MISSES_SHIFT), 1);
  uint64_t delay = 3 + log2_int(4 * nsym);
  return kChainCycles + (misses + 1 + 2 * (hits + 1)) * kSuperframeCycles + 2 * delay + recovery::kSlack;
}

// Largest k with P(Binomial(n, p) < k) at most tail
inline double binomial_lower(double n, double p, double tail) {
  if (n <= 0 || p <= 0) return 0;
  double pmf = std::exp(n * std::log1p(-p));
  double below = 0;
  double k = 0;
  while (below + pmf <= tail && k < n) {
    below += pmf;
    pmf *= (n - k) / (k + 1) * p / (1 - p);
    k++;
  }
  return k;
}

inline int llr_of(const std::vector<uint8_t>& data, int symbol, int pol, int bit) {
  int word = data[symbol * 4 + pol * 2] | (data[symbol * 4 + pol * 2 + 1] << 8);
  int nibble = (word >> (4 * bit)) & 0xF;
  return nibble >= 8 ? nibble - 16 : nibble;
}

// Bits of one polarization of a beat that differ from the sent ones, the sent data taken
// `shift` symbols earlier in the block (shift 1 is an output one symbol early). A zero LLR counts.
inline uint64_t beat_errors(const Stimulus& stim, const BeatRecord& beat, int superframe, int block, int pol, int shift,
                            uint64_t* bits) {
  int nsym = stim.ns / 2;
  uint64_t errors = 0;
  for (int symbol = shift; symbol < nsym - 1; symbol++) {
    uint8_t sent = stim.payload_bits(superframe, block * (nsym - 1) + symbol - shift, pol);
    for (int bit = 0; bit < stim.bits_per_symbol; bit++) {
      int value = llr_of(beat.data, symbol, pol, bit);
      if (value == 0 || (value < 0) != (((sent >> bit) & 1) != 0)) errors++;
      (*bits)++;
    }
  }
  return errors;
}

enum class XAlignment { aligned, early, other };

// Payload bits of a symbol turned by a quarter (times j)
inline int quarter_turn(const Stimulus& stim, int bits) {
  if (stim.mode == 1)
    return ((~bits >> 2) & 1) | (((bits >> 3) & 1) << 1) | ((bits & 1) << 2) | (((bits >> 1) & 1) << 3);
  return ((~bits >> 1) & 1) | ((bits & 1) << 1);
}

// Whether the X symbols of a beat equal the sent ones of its block taken `shift` symbols earlier,
// all turned alike by some quarter. A block whose lane 0 holds no pilot is turned by a random
// quadrant, so only the turn is free.
inline bool x_fits(const Stimulus& stim, const BeatRecord& beat, int superframe, int block, int shift) {
  int nsym = stim.ns / 2;
  for (int turns = 0; turns < 4; turns++) {
    bool fits = true;
    for (int symbol = shift; symbol < nsym - 1 && fits; symbol++) {
      int sent = stim.payload_bits(superframe, block * (nsym - 1) + symbol - shift, 0);
      for (int turn = 0; turn < turns; turn++) sent = quarter_turn(stim, sent);
      int decided = 0;
      for (int bit = 0; bit < stim.bits_per_symbol; bit++) decided |= (llr_of(beat.data, symbol, 0, bit) < 0) << bit;
      fits = decided == sent;
    }
    if (fits) return true;
  }
  return false;
}

// A complete superframe, flagged beats included: the sent superframe is the one that Y matches,
// and X is then aligned with it when nine in ten of its blocks fit as sent, one symbol early when
// nine in ten fit one symbol later in the stream, or neither
inline XAlignment align_x(const Stimulus& stim, const std::vector<const BeatRecord*>& frame) {
  int best = -1;
  uint64_t best_errors = 0;
  uint64_t y_bits = 0;
  for (int superframe = 0; superframe < stim.superframes; superframe++) {
    uint64_t bits = 0;
    uint64_t errors = 0;
    for (int block = 0; block < kDataBlocks && (best < 0 || errors < best_errors); block++)
      errors += beat_errors(stim, *frame[block], superframe, block, 1, 0, &bits);
    if (best < 0 || errors < best_errors) {
      best = superframe;
      best_errors = errors;
      y_bits = bits;
    }
  }
  if (best < 0 || best_errors * 10 > y_bits) return XAlignment::other;
  int aligned = 0;
  int early = 0;
  for (int block = 0; block < kDataBlocks; block++) {
    aligned += x_fits(stim, *frame[block], best, block, 0);
    early += x_fits(stim, *frame[block], best, block, 1);
  }
  if (10 * aligned >= 9 * kDataBlocks) return XAlignment::aligned;
  if (10 * early >= 9 * kDataBlocks) return XAlignment::early;
  return XAlignment::other;
}

// Checks shared by the stream events: the frame is lost and found again within the bound, with
// the equalizer held, every beat before, during and after the event right or flagged
inline void check_relock(Link& link, Verdict& verdict, uint64_t event, uint64_t bound) {
  char text[160];
  snprintf(text, sizeof(text), "frame lost and found again within %lu cycles of the event",
           static_cast<unsigned long>(bound));
  printf("framing: %s\n", text);
  recovery::check_path(link, event, recovery::Expect{{TG_SEQ_REHUNT}, {TG_SEQ_REHUNT}, false, bound});
  verdict.check(link.sticky & TG_STICKY_FRAME_LOSS, "frame lock falls after the stream moves (STICKY.FRAME_LOSS)");
  verdict.check(link.sticky & TG_STICKY_FRAME_LOCK, "frame lock rises again (STICKY.FRAME_LOCK)");
  verdict.check(link.count_log(recovery::kEvFrameLoss, link.mark_cycle) >= 1 || link.lost, "frame loss logged");
  verdict.check(link.colds == 0 && link.timeouts_counted == 0, "no cold start and no timeout");
}

// The transmitted stream advances by k symbols between two ADC samples while the link tracks
inline void test_jump(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  link.keep_data = true;
  recovery::Placement place;
  uint64_t event = place.at();
  recovery::start(link, lock_limit);
  uint32_t frm_cfg = link.apb.read(TG_FRM_CFG);
  link.run_to(event - 256);
  link.mark();
  link.run_to(recovery::end_of(bench));
  link.finish();

  check_relock(link, verdict, event, relock_bound(bench.stim.ns / 2, frm_cfg));
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  recovery::check_payload(link, true);
}

// An ADC clock step beyond the timing loop's range: whatever the fallback, the symbols slipped
// before a lock falls must not leave unflagged, and the link must come back to TRACK
inline void test_clock_step(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  link.keep_data = true;
  recovery::Placement place;
  uint64_t event = place.at();
  recovery::start(link, lock_limit);
  link.run_to(event - 256);
  link.mark();
  link.run_to(recovery::end_of(bench));
  link.finish();

  std::vector<unsigned> path = link.path_after(link.mark_cycle);
  printf("framing: fallback path %s\n", recovery::names(path).c_str());
  verdict.check(!path.empty(), "the clock step takes the link out of TRACK");
  std::vector<recovery::Visit> visits = link.visits_after(link.mark_cycle);
  verdict.check(!visits.empty() && visits.back().state == TG_SEQ_TRACK, "back in TRACK after the clock returns");
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  recovery::check_payload(link, true);
}

// The last X data symbol of block 63 carries the quadrant of the X header in every superframe, so
// the five equal known symbols of X are preceded by a sixth. Each event moves the stream and so
// the lane of the headers, and each TRACK that follows is one more acquisition to check.
inline void test_early_x(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  link.keep_data = true;
  recovery::Placement place;
  std::vector<uint64_t> events;
  for (int index = 0; place.has("at" + std::to_string(index)); index++) events.push_back(place.at(index));

  // TRACK must last only 512 cycles before the fallback counts clear, so that a frame loss per
  // event never escalates to a cold start
  recovery::start(link, lock_limit, [&] { link.set_timeout(TG_SEQ_TRACK, 8); });
  uint32_t frm_cfg = link.apb.read(TG_FRM_CFG);
  uint64_t bound = relock_bound(bench.stim.ns / 2, frm_cfg);
  link.mark();
  link.run_to(recovery::end_of(bench));
  link.finish();

  // Acquisition windows: from each TRACK to the next event
  std::vector<uint64_t> starts = {link.track_after(0)};
  int late = 0;
  for (uint64_t event : events) {
    uint64_t track = link.track_after(event);
    if (!track || track > event + bound) {
      if (late++ < 5)
        fprintf(stderr, "framing: no TRACK within %lu cycles of the event at %lu (TRACK at %lu)\n",
                static_cast<unsigned long>(bound), static_cast<unsigned long>(event), static_cast<unsigned long>(track));
    }
    starts.push_back(track);
  }

  int early = 0;
  int unchecked = 0;
  for (size_t index = 0; index < starts.size(); index++) {
    uint64_t from = starts[index];
    uint64_t to = index < events.size() ? events[index] : recovery::end_of(bench);
    int counts[3] = {0, 0, 0};
    std::vector<const BeatRecord*> frame;
    for (const BeatRecord& beat : link.beats) {
      if (!from || beat.cycle < from || beat.cycle >= to) continue;
      if (beat.index == 0) frame.clear();
      frame.push_back(&beat);
      if (beat.last && frame.size() == kDataBlocks && frame.front()->index == 0)
        counts[static_cast<int>(align_x(bench.stim, frame))]++;
    }
    printf("framing: acquisition %zu, TRACK at %lu: %d superframes with X aligned, %d with X one symbol early, "
           "%d neither\n", index, static_cast<unsigned long>(from), counts[0], counts[1], counts[2]);
    early += counts[1] > 0;
    unchecked += counts[0] + counts[1] == 0;
  }
  printf("framing: %zu acquisitions, %d with X one symbol early, %d without a superframe to check\n", starts.size(),
         early, unchecked);
  verdict.check(late == 0, "TRACK within the relock bound after every event");
  verdict.check(early == 0, "X locks at its own header in every acquisition");
  verdict.check(unchecked == 0, "every acquisition delivers a complete superframe before the next event");
  verdict.check(link.colds == 0, "no cold start");
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  recovery::check_payload(link, true);
}

// CNT_PILOT_ERR on a noisy link. The double-precision model decides each pilot in the quadrant
// that the known symbols on either side agree on, and its rate, worsened by the Q-factor margin of
// the link tests for the upper end, bounds the count. The header count gives a second figure that
// needs no model. A header block is turned by its own symbol 0, so its other NSYM-1 symbols carry
// their own errors and one more bit each whenever symbol 0 is wrong, which puts the header rate at
// about 2 (NSYM-1) / NSYM times the pilot rate for independent errors (the model reads 1.8 at
// NS = 8 and 10 dB). Given the sum of both counts, the pilot count is binomial whatever the error
// rate, and we allow the header rate up to twice that factor, since one phase excursion of tg_cpr
// can turn neighbouring symbols together.
inline void test_pilot_errors(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  LinkState state = link_start(bench, verdict, lock_limit, nullptr);
  if (state.locked) link_measure(bench, state);
  char text[240];
  double nsym = bench.stim.ns / 2;
  double superframes = static_cast<double>(state.window_superframes);
  double pilot_bits = superframes * kDataBlocks * 4;
  double header_bits = superframes * 4 * nsym;
  double pilots = state.pilot_errors;
  double headers = state.header_errors;
  printf("pilot errors: %.0f superframes, CNT_PILOT_ERR %.0f of %.0f bits (%.2e), CNT_HEADER_ERR %.0f of %.0f bits "
         "(%.2e)\n", superframes, pilots, pilot_bits, pilots / std::max(pilot_bits, 1.0), headers, header_bits,
         headers / std::max(header_bits, 1.0));
  verdict.check(superframes >= 100, "at least 100 superframes counted under lock");

  double model_errors = state.model["pilot_errors_by_neighbours"];
  double model_bits = state.model["pilot_bits_by_neighbours"];
  verdict.check(model_bits > 0, "model pilot error count present");
  double model_rate = model_errors / std::max(model_bits, 1.0);
  double low = binomial_lower(pilot_bits, model_rate, kCountTail);
  double high = allowed_errors(model_errors, model_bits, pilot_bits);
  snprintf(text, sizeof(text), "CNT_PILOT_ERR %.0f within %.0f to %.0f (model pilot bit error rate %.2e, the upper "
           "end at a Q-factor 0.5 dB below the model's)", pilots, low, high, model_rate);
  verdict.check(pilots >= low && pilots <= high, text);

  double factor = 2 * 2 * (nsym - 1) / nsym;
  double total = pilots + headers;
  double least = binomial_lower(total, pilot_bits / (pilot_bits + factor * header_bits), kCountTail);
  snprintf(text, sizeof(text), "CNT_PILOT_ERR %.0f at least %.0f of the %.0f pilot and header errors (header rate up "
           "to %.1f times the pilot rate)", pilots, least, total, factor);
  verdict.check(total > 0 && pilots >= least, text);
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

}  // namespace framing_checks

// Runs the named test and returns true, or returns false when the name is not one of these
inline bool run_framing_test(const std::string& test, Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  using namespace framing_checks;
  if (test == "frame_jump") {
    test_jump(bench, verdict, lock_limit);
  } else if (test == "frame_clock_step") {
    test_clock_step(bench, verdict, lock_limit);
  } else if (test == "frame_early_x") {
    test_early_x(bench, verdict, lock_limit);
  } else if (test == "frame_pilot_errors") {
    test_pilot_errors(bench, verdict, lock_limit);
  } else {
    return false;
  }
  return true;
}
