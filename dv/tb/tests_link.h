// Link tests: formats, frequency range and channel impairments
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

using KeyValues = std::map<std::string, double>;

constexpr uint32_t kCountersAll = (1u << TG_COUNTERS) - 1;
constexpr double kMonitorMarginDb = 0.5;

// An LLR rounds to zero within 2048 / scale LSB of a threshold and counts as an error. At the reset
// scale of 32 that is 64 LSB, 0.28 a in 16QAM, so erasures would outnumber the hard errors that the
// model counts. At 128 the zone is 16 LSB.
constexpr uint32_t kLlrScale = 128;

// Errors allowed for a count when the model's error rate is worsened by a Q-factor 0.5 dB lower,
// plus three standard deviations and three errors
inline double allowed_errors(double model_errors, double model_bits, double bits) {
  double allowed_rate = margin_rate(model_errors, model_bits);
  return allowed_rate * bits + 3.0 * std::sqrt(allowed_rate * bits) + 3.0;
}

constexpr double kCountTail = 1e-4;

inline double gaussian_tail(double q_db) { return 0.5 * std::erfc(std::pow(10.0, q_db / 20) / std::sqrt(2.0)); }

// A header block is turned by the quadrant of its symbol 0, so a wrong symbol 0 also turns the other
// NSYM - 1 symbols of its polarization by a quarter, one bit each
inline double header_errors_allowed(double q_db, double superframes, double nsym) {
  double p = gaussian_tail(q_db);
  return binomial_quantile(superframes * 4 * nsym, p, kCountTail / 2) +
         (nsym - 1) * binomial_quantile(superframes * 2, 2 * p, kCountTail / 2);
}

// A pilot is compared with the quadrant its two neighbors agree on, so each of its bits is wrong
// with the probability of a data bit at the same distance from its threshold. The pilots' level
// Q-factor understates that tail in impaired channels, so the model's BER counts too.
inline double pilot_errors_allowed(double level_q_db, double ber_q_db, double bits) {
  double p = std::max(gaussian_tail(level_q_db), gaussian_tail(ber_q_db));
  return binomial_quantile(bits, p, kCountTail);
}

struct LinkState {
  KeyValues link;
  KeyValues model;
  bool locked = false;
  uint64_t lock_cycle = 0;
  uint32_t cold_attempts = 0;
  uint32_t hypothesis = 0;
  uint32_t frame_losses = 0;
  uint64_t window_superframes = 0;
  uint32_t header_errors = 0;
  uint32_t pilot_errors = 0;
  uint32_t slips = 0;
  uint32_t sticky = 0;
  double snr = 0, q = 0, evm = 0;
  int readings = 0;
};

// Writes the coefficient set of a file into the inactive bank and swaps, returns the cycles it took
inline bool load_coefficients(Bench& bench, const std::vector<uint32_t>& words, uint64_t* swap_cycle) {
  for (size_t k = 0; k < words.size(); k++) bench.apb.write(kRegCoef + 4 * k, words[k]);
  bench.apb.write(kRegCdSwap, 1);
  for (int poll = 0; poll < 400 && !bench.timed_out; poll++) {
    if (!(bench.apb.read(kRegStatus) & kStatusSwapPending)) {
      if (swap_cycle) *swap_cycle = bench.cycle;
      return true;
    }
    bench.run(4);
  }
  return false;
}

inline std::vector<uint32_t> coefficient_words(const std::string& path) {
  std::vector<uint32_t> words;
  std::ifstream in(path);
  int real, imag;
  while (in >> real >> imag) words.push_back((static_cast<uint32_t>(imag & 0x3FFF) << 14) | static_cast<uint32_t>(real & 0x3FFF));
  return words;
}

// Reset, unit settings, the start-up sequence of the interface specification and the wait for the first beat
inline LinkState link_start(Bench& bench, Verdict& verdict, uint64_t lock_limit, const std::function<void()>& setup,
                            const std::function<void(uint32_t)>& watch = nullptr) {
  LinkState state;
  state.link = read_key_values("link.txt");
  state.model = read_key_values("model.txt");
  verdict.check(!state.link.empty(), "link description (link.txt) present");
  if (!state.model.empty())
    verdict.check(state.model["llr_scale"] == kLlrScale, "model erases LLRs at the programmed scale");
  bench.hard_reset();
  bench.apb.write(TG_ING_DESKEW, static_cast<uint32_t>(state.link["deskew"]));
  bench.apb.write(TG_DEMAP_CFG, kLlrScale | (8u << TG_DEMAP_CFG_MON_WIN_SHIFT));
  if (setup) setup();
  verdict.check(bench.program(), "CD bank swap taken");
  uint64_t start = bench.cycle;
  while (!bench.timed_out && bench.stimulus_left() && bench.cycle - start < lock_limit && bench.board.beats == 0) {
    bench.run(256);
    if (watch) watch(bench.apb.read(kRegStatus));
    if (((bench.cycle - start) & 0x3FF) < 256) bench.poll_status();
  }
  state.locked = bench.board.beats > 0;
  verdict.check(state.locked, "frame lock (first beat) within the lock limit");
  if (state.locked) {
    state.lock_cycle = bench.board.first_beat_cycle;
    printf("lock: first beat at cycle %lu\n", static_cast<unsigned long>(state.lock_cycle));
  }
  return state;
}

// From one superframe after lock to just before the stimulus ends: counters cleared at the start,
// monitors averaged over one reading per 1,024 cycles, frame lock watched
inline void link_measure(Bench& bench, LinkState& state, const std::function<void()>& during = nullptr) {
  const uint64_t tail = 600;
  uint64_t superframe_cycles = 64 * 1024 / 1023 + 8;
  bench.run(superframe_cycles);
  state.cold_attempts = bench.apb.read(TG_CNT_COLD);
  bench.apb.write(TG_CNT_CLEAR, kCountersAll);
  bench.apb.write(kRegSticky, TG_STICKY_ALL);
  uint64_t superframes_before = bench.board.complete + bench.board.cut;
  bool was_locked = true;

  while (!bench.timed_out && bench.position + tail + 1024 < bench.stim.cycles) {
    bench.run(1024);
    if (during) during();
    uint32_t status = bench.apb.read(kRegStatus);
    bool frame_lock = (status & TG_STATUS_FRM_LOCK) != 0;
    if (was_locked && !frame_lock) state.frame_losses++;
    was_locked = frame_lock;
    if (frame_lock) {
      state.hypothesis = (status >> TG_STATUS_FRM_HYPOTHESIS_SHIFT) & TG_STATUS_FRM_HYPOTHESIS_MASK;
      uint32_t snr_q = bench.apb.read(TG_MON_SNR_Q);
      uint32_t evm = bench.apb.read(TG_MON_EVM);
      state.snr += monitor_db(snr_q, 0);
      state.q += monitor_db(snr_q, 16);
      state.evm += monitor_db(evm, 0);
      state.readings++;
    }
  }

  state.header_errors = bench.apb.read(TG_CNT_HEADER_ERR);
  state.pilot_errors = bench.apb.read(TG_CNT_PILOT_ERR);
  state.slips = bench.apb.read(TG_CNT_SLIP);
  state.sticky = bench.apb.read(kRegSticky);
  state.window_superframes = bench.board.complete + bench.board.cut - superframes_before;
  if (state.readings) {
    state.snr /= state.readings;
    state.q /= state.readings;
    state.evm /= state.readings;
  }
  printf("monitors: %d readings, SNR %.2f dB, Q %.2f dB, EVM %.2f dB; model SNR %.2f, Q %.2f, EVM %.2f\n",
         state.readings, state.snr, state.q, state.evm, state.model["mon_snr_db"], state.model["mon_q_db"],
         state.model["mon_evm_db"]);
  printf("counters: %lu superframes, header errors %u, pilot errors %u, slips %u, sticky 0x%04x, cold attempts %u\n",
         static_cast<unsigned long>(state.window_superframes), state.header_errors, state.pilot_errors, state.slips,
         state.sticky, state.cold_attempts);
  bench.run_rest();
  bench.board.print();
}

// SNR, Q-factor, EVM and the pilot and header bit errors against the model
inline void check_monitors(Bench& bench, Verdict& verdict, LinkState& state) {
  char text[200];
  verdict.check(state.model.count("mon_snr_db") != 0, "model monitor values present");
  verdict.check(state.readings >= 4, "at least four monitor readings under frame lock");
  if (!state.model.count("mon_snr_db") || !state.readings) return;

  const struct {
    const char* name;
    double seen;
    double expected;
  } monitors[] = {{"SNR", state.snr, state.model["mon_snr_db"]},
                  {"Q-factor", state.q, state.model["mon_q_db"]},
                  {"EVM", state.evm, state.model["mon_evm_db"]}};
  for (const auto& monitor : monitors) {
    snprintf(text, sizeof(text), "%s monitor %.2f dB within %.1f dB of the model's %.2f dB", monitor.name, monitor.seen,
             kMonitorMarginDb, monitor.expected);
    verdict.check(std::fabs(monitor.seen - monitor.expected) <= kMonitorMarginDb, text);
  }

  // Header and pilot bit errors against the model's level Q-factors, lowered by the accuracy margin
  double nsym = bench.stim.ns / 2;
  double superframes = static_cast<double>(state.window_superframes);
  double header_q = state.model["header_q_db"] - kMonitorMarginDb;
  double pilot_q = state.model["pilot_q_db"] - kMonitorMarginDb;
  double allowed = header_errors_allowed(header_q, superframes, nsym);
  snprintf(text, sizeof(text), "header bit errors %u within %.0f (model header Q %.2f dB, %.0f of %.0f bits)",
           state.header_errors, allowed, state.model["header_q_db"], state.model["header_bit_errors"],
           state.model["header_bits"]);
  verdict.check(state.model.count("header_q_db") != 0 && state.header_errors <= allowed, text);
  double ber_q = state.model["q_ber_db"] - kMonitorMarginDb;
  allowed = pilot_errors_allowed(pilot_q, ber_q, superframes * kDataBlocks * 4);
  snprintf(text, sizeof(text), "pilot bit errors %u within %.0f (model pilot Q %.2f dB, Q from BER %.2f dB, %.0f errors)",
           state.pilot_errors, allowed, state.model["pilot_q_db"], state.model["q_ber_db"],
           state.model["pilot_bit_errors"]);
  verdict.check(state.model.count("pilot_q_db") != 0 && state.model.count("q_ber_db") != 0 &&
                    state.pilot_errors <= allowed,
                text);
}

inline void check_ber(Bench& bench, Verdict& verdict, LinkState& state) {
  verdict.check(!state.model.empty(), "model result (model.txt) present");
  double bits = static_cast<double>(bench.board.bits_checked);
  uint64_t possible = bench.board.complete * kDataBlocks * (bench.stim.ns / 2 - 1) * 2 * bench.stim.bits_per_symbol;
  verdict.check(bits > 0 && bits >= 0.5 * static_cast<double>(possible), "at least half the recovered bits unflagged");
  if (state.model.empty() || bits <= 0) return;
  double q_linear = std::pow(10.0, (state.model["q_ber_db"] - 0.5) / 20.0);
  double allowed_ber = 0.5 * std::erfc(q_linear / std::sqrt(2.0));
  double allowed = allowed_ber * bits + 3.0 * std::sqrt(allowed_ber * bits) + 3.0;
  printf("ber: design %.3e (%lu errors), model %.3e (Q %.2f dB), allowed %.0f errors\n",
         static_cast<double>(bench.board.bit_errors) / bits, static_cast<unsigned long>(bench.board.bit_errors),
         state.model["bit_errors"] / std::max(state.model["bits"], 1.0), state.model["q_ber_db"], allowed);
  verdict.check(static_cast<double>(bench.board.bit_errors) <= allowed, "BER within the margin of the model");
}

inline void check_clean(Bench& bench, Verdict& verdict) {
  verdict.check(bench.board.complete >= 2, "at least two complete superframes");
  verdict.check(bench.board.bit_errors == 0, "every payload bit recovered");
  verdict.check(bench.board.suspect_beats == 0, "no suspect beat after lock");
}

// Frame lock from the first beat to the end, and every superframe the one after the last
inline void check_frame_held(Bench& bench, Verdict& verdict, const LinkState& state) {
  verdict.check(state.frame_losses == 0, "frame lock held through the run");
  verdict.check(!(state.sticky & TG_STICKY_FRAME_LOSS), "STICKY.FRAME_LOSS clear after lock");
  verdict.check(bench.board.cut == 0 && bench.board.realigned == 0, "no superframe cut, skipped or repeated");
}

// The hunt's swap, and no conjugation left to the frame: the sequencer moves a conjugation that the
// frame finds to ingress, ahead of the CD equalizer
inline void check_hypothesis(Verdict& verdict, LinkState& state) {
  uint32_t expected = static_cast<uint32_t>(state.link["swap"]) << 1;
  char text[160];
  snprintf(text, sizeof(text), "FRM_HYPOTHESIS %u equals {swap, 0} %u of the channel after %u cold attempt(s)",
           state.hypothesis, expected, state.cold_attempts);
  verdict.check(state.hypothesis == expected, text);
}

static void test_link(Bench& bench, Verdict& verdict, uint64_t lock_limit, bool clean) {
  LinkState state = link_start(bench, verdict, lock_limit, nullptr);
  if (state.locked) link_measure(bench, state);
  if (clean) {
    check_clean(bench, verdict);
    check_frame_held(bench, verdict, state);
    check_hypothesis(verdict, state);
  } else {
    check_ber(bench, verdict, state);
  }
  check_monitors(bench, verdict, state);
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// Fine loop alone at the edge of its range: the coarse term held at zero (kappa 0) and the disagreement
// bound at its maximum, so the sequencer never asks for a new coarse estimate
static void test_edge_held(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  LinkState state = link_start(bench, verdict, lock_limit, [&] {
    bench.apb.write(TG_FOE_KAPPA, 0);
    bench.apb.write(TG_FOE_DISAGREE, 0xFFFF);
  });
  if (state.locked) link_measure(bench, state);
  check_ber(bench, verdict, state);
  check_monitors(bench, verdict, state);
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// A number field of the channel description (channel.json)
inline double channel_number(const std::string& key) {
  std::ifstream in("channel.json");
  std::string text((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  size_t at = text.find("\"" + key + "\"");
  if (at == std::string::npos || (at = text.find(':', at)) == std::string::npos) return std::nan("");
  return std::strtod(text.c_str() + at + 1, nullptr);
}

// Fine loop alone at the edge of its range, in the configuration that allows it: unit CD
// coefficients on a channel without CD, so that no matched filter cuts the band ahead of tg_tr,
// the coarse term held at zero (kappa 0) and the disagreement bound at its maximum. At the first
// beat the fine term must hold the offset, and the link must then run clean.
static void test_edge_plain(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  const double symbol_rate = 64 * 533.333333e6;
  double offset = channel_number("freq_offset_hz") / symbol_rate * 65536.0;
  verdict.check(!std::isnan(offset) && channel_number("cd_ps_nm") == 0.0,
                "channel without CD and with a known offset (channel.json)");

  // The unit set goes in at the first status poll, while the sequencer still holds the chain in
  // COLD or SETTLE
  std::vector<uint32_t> unit(8 * bench.stim.ns, 4096u);
  bool swapped = false;
  uint32_t swap_state = 0;
  LinkState state = link_start(
      bench, verdict, lock_limit,
      [&] {
        bench.apb.write(TG_FOE_KAPPA, 0);
        bench.apb.write(TG_FOE_DISAGREE, 0xFFFF);
      },
      [&](uint32_t) {
        if (swapped) return;
        swapped = load_coefficients(bench, unit, nullptr);
        swap_state = bench.apb.read(kRegStatus) & kStatusStateMask;
      });
  char text[200];
  snprintf(text, sizeof(text), "unit CD coefficients swapped in before TIMING (state %u)", swap_state);
  verdict.check(swapped && swap_state <= TG_SEQ_SETTLE, text);
  if (state.locked) {
    uint32_t freq = bench.apb.read(TG_MON_FOE_FREQ);
    double word = static_cast<int16_t>(freq >> 16);
    double fine = static_cast<int16_t>(freq & 0xFFFF);
    snprintf(text, sizeof(text), "word %.0f plus fine term %.0f within 131 (0.002 Rs) of the offset %.0f at the first beat",
             word, fine, offset);
    verdict.check(std::fabs(word + fine - offset) <= 131.0, text);
    snprintf(text, sizeof(text), "fine term %.0f holds at least half the offset at the first beat", fine);
    verdict.check(fine * offset > 0 && std::fabs(fine) >= 0.5 * std::fabs(offset), text);
    link_measure(bench, state);
  }
  check_clean(bench, verdict);
  check_frame_held(bench, verdict, state);
  check_hypothesis(verdict, state);
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// An idle cycle of the ADC cuts the stream in mid-header after lock
static void test_header_bubble(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  LinkState state = link_start(bench, verdict, lock_limit, nullptr);
  if (state.locked) link_measure(bench, state);
  int gaps = 0;
  for (int index = 0; index < static_cast<int>(state.link["header_gaps"]); index++) {
    double cycle = state.link["header_gap_" + std::to_string(index)];
    if (cycle > static_cast<double>(state.lock_cycle) + 2048 && cycle + 2048 < static_cast<double>(bench.stim.cycles)) {
      printf("header gap: idle cycle %.0f cuts a header\n", cycle);
      gaps++;
    }
  }
  verdict.check(gaps > 0, "an idle cycle lands on a header while frame lock is held");
  check_clean(bench, verdict);
  check_frame_held(bench, verdict, state);
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// New CD coefficients under traffic, swapped back and forth every 2,500 cycles
static void test_bank_swap(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  LinkState state = link_start(bench, verdict, lock_limit, nullptr);
  std::vector<uint32_t> sets[2] = {coefficient_words("cd_coef.txt"), coefficient_words("cd_coef_alt.txt")};
  verdict.check(sets[1].size() == static_cast<size_t>(8 * bench.stim.ns), "second coefficient set present");
  if (!state.locked || sets[1].empty()) return;

  int swaps = 0;
  int taken = 0;
  int refused_ok = 0;
  uint32_t bank = (bench.apb.read(kRegStatus) & TG_STATUS_ACTIVE_BANK) ? 1 : 0;
  uint64_t next = bench.cycle + 2500;
  link_measure(bench, state, [&] {
    if (bench.cycle < next) return;
    const std::vector<uint32_t>& words = sets[(swaps + 1) & 1];
    for (size_t k = 0; k < words.size(); k++) bench.apb.write(kRegCoef + 4 * k, words[k]);
    bench.apb.write(kRegCdSwap, 1);

    // A write while the swap is pending must be refused and leave the bank alone
    bench.apb.write(kRegCoef + 4, 0x1000, true);
    uint64_t swap_cycle = 0;
    for (int poll = 0; poll < 400; poll++) {
      if (!(bench.apb.read(kRegStatus) & kStatusSwapPending)) {
        swap_cycle = bench.cycle;
        break;
      }
      bench.run(2);
    }
    uint32_t now = (bench.apb.read(kRegStatus) & TG_STATUS_ACTIVE_BANK) ? 1 : 0;
    if (swap_cycle && now != bank) taken++;
    bank = now;
    if (bench.apb.read(kRegCoef + 4) == sets[swaps & 1][1]) refused_ok++;
    printf("bank swap %d: taken at cycle %lu, active bank %u\n", swaps + 1, static_cast<unsigned long>(swap_cycle), now);
    swaps++;
    next = bench.cycle + 2500;
  });

  uint32_t parity = bench.apb.read(TG_CNT_PARITY);
  printf("bank swap: %d requested, %d taken, %d refused writes left the bank alone\n", swaps, taken, refused_ok);
  verdict.check(swaps >= 3 && taken == swaps, "at least three swaps taken under traffic, ACTIVE_BANK toggling");
  verdict.check(refused_ok == swaps, "the coefficient write during each pending swap changed nothing");
  verdict.check(parity == 0 && !(state.sticky & TG_STICKY_PARITY), "no parity error on intact coefficients");
  check_clean(bench, verdict);
  check_frame_held(bench, verdict, state);
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// Per-tap steps: the same stimulus with the steps clamped to one value and with adaptation on
static void test_step_adapt(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  const uint32_t mu_shift = 12;
  const uint32_t settings[2] = {mu_shift | (mu_shift << TG_MIMO_STEP_MIN_SHIFT) | (mu_shift << TG_MIMO_STEP_MAX_SHIFT),
                                mu_shift | (2u << TG_MIMO_STEP_MIN_SHIFT) | (12u << TG_MIMO_STEP_MAX_SHIFT)};
  const char* names[2] = {"clamped", "adapting"};
  uint64_t equalizer_lock[2] = {0, 0};
  uint64_t signature[2] = {0, 0};
  uint64_t errors_before = 0;
  uint64_t bits_before = 0;
  bench.watchdog += bench.stim.cycles + 4 * lock_limit;

  for (int run = 0; run < 2; run++) {
    bench.position = 0;
    uint64_t start = bench.cycle;
    uint64_t hash = 1469598103934665603ull;
    bench.beat_hook = [&hash](const Beat& beat) {
      for (uint8_t byte : beat.data) hash = (hash ^ byte) * 1099511628211ull;
    };
    LinkState state = link_start(bench, verdict, lock_limit, [&] { bench.apb.write(TG_MIMO_STEP, settings[run]); },
                                 [&](uint32_t status) {
                                   if (!equalizer_lock[run] && (status & TG_STATUS_MIMO_LOCK)) equalizer_lock[run] = bench.cycle - start;
                                 });
    if (state.locked) link_measure(bench, state);
    signature[run] = hash;
    bench.beat_hook = nullptr;

    uint64_t errors = bench.board.bit_errors - errors_before;
    uint64_t bits = bench.board.bits_checked - bits_before;
    errors_before = bench.board.bit_errors;
    bits_before = bench.board.bits_checked;
    double allowed = allowed_errors(state.model["bit_errors"], state.model["bits"], static_cast<double>(bits));
    printf("steps %s: equalizer lock by cycle %lu, frame lock at cycle %lu, %lu errors in %lu bits, allowed %.0f\n",
           names[run], static_cast<unsigned long>(equalizer_lock[run]),
           static_cast<unsigned long>(state.lock_cycle - std::min(state.lock_cycle, start)),
           static_cast<unsigned long>(errors), static_cast<unsigned long>(bits), allowed);
    char text[120];
    snprintf(text, sizeof(text), "steps %s: BER within the margin of the model", names[run]);
    verdict.check(bits > 0 && static_cast<double>(errors) <= allowed, text);
  }
  verdict.check(signature[0] != signature[1], "adapting steps change the equalizer's output against clamped steps");
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// Superframes of either format against the transmitted ones, for the mode change
class MixedBoard {
 public:
  MixedBoard(const Stimulus& stim, const KeyValues& link) : stim_(stim), nsym_(stim.ns / 2) {
    for (int index = 0;; index++) {
      auto found = link.find("superframe_mode_" + std::to_string(index));
      if (found == link.end()) break;
      modes_.push_back(static_cast<int>(found->second));
    }
  }

  void on_beat(const Beat& beat) {
    current_.push_back(beat);
    if (beat.last) {
      if (current_.size() == kDataBlocks) finish();
      current_.clear();
    }
  }

  // Superframes that end within settle_cycles after a commit may carry either format and are only counted
  std::vector<uint64_t> commits;
  uint64_t settle_cycles = 0;
  uint64_t transition_superframes = 0;
  uint64_t transition_errors = 0;
  uint64_t superframes[2] = {0, 0};
  uint64_t errors[2] = {0, 0};
  uint64_t bits[2] = {0, 0};
  uint64_t keep_errors = 0;
  uint64_t unmatched = 0;
  uint64_t first_clean[2] = {0, 0};
  std::vector<int> modes_;

 private:
  int llr(const Beat& beat, int symbol, int pol, int bit) const {
    int field = beat.data[symbol * 4 + pol * 2] | (beat.data[symbol * 4 + pol * 2 + 1] << 8);
    int nibble = (field >> (4 * bit)) & 0xF;
    return nibble >= 8 ? nibble - 16 : nibble;
  }

  uint64_t count(int superframe, uint64_t* checked) const {
    int bps = modes_[superframe] ? 4 : 2;
    uint64_t wrong = 0;
    for (int block = 0; block < kDataBlocks; block++) {
      const Beat& beat = current_[block];
      if (beat.user) continue;
      for (int symbol = 0; symbol < nsym_ - 1; symbol++) {
        for (int pol = 0; pol < 2; pol++) {
          uint8_t sent = stim_.payload_bits(superframe, block * (nsym_ - 1) + symbol, pol);
          for (int bit = 0; bit < bps; bit++) {
            int value = llr(beat, symbol, pol, bit);
            if (value == 0 || (value < 0) != (((sent >> bit) & 1) != 0)) wrong++;
            (*checked)++;
          }
        }
      }
    }
    return wrong;
  }

  void finish() {
    int best = -1;
    uint64_t best_errors = 0;
    uint64_t best_bits = 0;
    // After a gap of several superframes (a lock loss or the flush of a format change) the next
    // one is searched for in the whole stimulus
    uint64_t end = current_.back().cycle;
    if (last_end_ && end - last_end_ > 3 * (end - current_.front().cycle)) expected_ = -1;
    last_end_ = end;
    int first = expected_ < 0 ? 0 : std::max(0, expected_ - 1);
    int last = expected_ < 0 ? static_cast<int>(modes_.size()) - 1 : std::min(static_cast<int>(modes_.size()) - 1, expected_ + 3);
    for (int candidate = first; candidate <= last; candidate++) {
      uint64_t checked = 0;
      uint64_t wrong = count(candidate, &checked);
      if (checked && (best < 0 || wrong * best_bits < best_errors * checked)) {
        best = candidate;
        best_errors = wrong;
        best_bits = checked;
      }
    }
    if (best < 0) return;
    for (uint64_t commit : commits) {
      if (end >= commit && end < commit + settle_cycles) {
        transition_superframes++;
        transition_errors += best_errors;
        expected_ = -1;
        return;
      }
    }
    if (best_errors * 10 > best_bits) {
      unmatched++;
      if (unmatched <= 8) printf("mode change: superframe ending at cycle %lu matches none, %lu of %lu unflagged bits wrong\n",
                                 static_cast<unsigned long>(end), static_cast<unsigned long>(best_errors),
                                 static_cast<unsigned long>(best_bits));
      expected_ = -1;
      return;
    }
    expected_ = best + 1;
    int mode = modes_[best];
    superframes[mode]++;
    errors[mode] += best_errors;
    bits[mode] += best_bits;
    if (!first_clean[mode] && best_errors == 0) first_clean[mode] = current_.back().cycle;
    for (const Beat& beat : current_) {
      for (size_t byte = 0; byte < beat.keep.size(); byte++) {
        bool kept = mode == 1 || (byte % 2 == 0);
        if (beat.keep[byte] != kept || (!kept && beat.data[byte] != 0)) {
          keep_errors++;
          break;
        }
      }
    }
  }

  const Stimulus& stim_;
  int nsym_;
  int expected_ = -1;
  uint64_t last_end_ = 0;
  std::vector<Beat> current_;
};

// QPSK to 16QAM and back on a running link, through MODE and COMMIT as the transmitter changes
static void test_mode_change(Bench& bench, Verdict& verdict, uint64_t lock_limit, bool strict_commit) {
  LinkState state = link_start(bench, verdict, lock_limit, nullptr);
  MixedBoard mixed(bench.stim, state.link);
  mixed.settle_cycles = 4 * 66;
  bench.beat_hook = [&mixed](const Beat& beat) { mixed.on_beat(beat); };
  verdict.check(!mixed.modes_.empty(), "superframe modes of the channel present");

  const uint64_t switches[2] = {static_cast<uint64_t>(state.link["switch_cycle_0"]),
                                static_cast<uint64_t>(state.link["switch_cycle_1"])};
  uint64_t commit_cycle[2] = {0, 0};
  for (int change = 0; change < 2 && state.locked; change++) {
    while (!bench.timed_out && bench.position < switches[change]) bench.run(1);
    bench.apb.write(kRegMode, change == 0 ? TG_MODE_16QAM : 0);
    bench.apb.write(kRegCommit, 1);
    commit_cycle[change] = bench.cycle;
    mixed.commits.push_back(bench.cycle);
    // The specification leaves the blocks in flight at a MODE commit open, so by default their
    // beats are excused from the placement as from the error count
    if (!strict_commit) bench.board.excused.push_back({bench.cycle, bench.cycle + mixed.settle_cycles});
    uint64_t before = mixed.superframes[change == 0 ? 1 : 0];
    uint64_t start = bench.cycle;
    while (!bench.timed_out && bench.stimulus_left() && mixed.superframes[change == 0 ? 1 : 0] == before &&
           bench.cycle - start < lock_limit)
      bench.run(256);
    printf("mode change %d: commit at cycle %lu, first superframe in the new mode at cycle %lu\n", change + 1,
           static_cast<unsigned long>(commit_cycle[change]), static_cast<unsigned long>(bench.cycle));
    char text[120];
    snprintf(text, sizeof(text), "superframes recovered in %s after the change within the lock limit",
             change == 0 ? "16QAM" : "QPSK");
    verdict.check(mixed.superframes[change == 0 ? 1 : 0] > before, text);
  }
  bench.run_rest();
  bench.beat_hook = nullptr;
  bench.board.print();

  printf("mode change: %lu superframes at the changes with %lu errors\n",
         static_cast<unsigned long>(mixed.transition_superframes), static_cast<unsigned long>(mixed.transition_errors));
  printf("mode change: QPSK %lu superframes, %lu errors in %lu bits; 16QAM %lu superframes, %lu errors in %lu bits; %lu unmatched\n",
         static_cast<unsigned long>(mixed.superframes[0]), static_cast<unsigned long>(mixed.errors[0]),
         static_cast<unsigned long>(mixed.bits[0]), static_cast<unsigned long>(mixed.superframes[1]),
         static_cast<unsigned long>(mixed.errors[1]), static_cast<unsigned long>(mixed.bits[1]),
         static_cast<unsigned long>(mixed.unmatched));
  verdict.check(mixed.superframes[0] >= 4 && mixed.superframes[1] >= 4, "complete superframes in both formats");
  verdict.check(mixed.errors[0] == 0 && mixed.errors[1] == 0, "every unflagged payload bit right in both formats");
  verdict.check(mixed.keep_errors == 0, "tkeep pattern of each superframe's format");
  verdict.check(mixed.unmatched == 0, "every complete superframe matches a transmitted one");
  verdict.check(bench.apb.failures == 0, "APB responses");
  verdict.check(bench.axis.failures == 0, "AXI4-Stream handshake");
  verdict.check(bench.board.structure_errors == 0, "superframe structure (tlast every 63 beats, cut ones flagged)");
  check_placement(bench, verdict, mixed.modes_);
}

// Runs the named test and returns true, or returns false when the name is not one of these
inline bool run_link_test(const std::string& test, Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  if (test == "link_clean") {
    test_link(bench, verdict, lock_limit, true);
  } else if (test == "link_operating") {
    test_link(bench, verdict, lock_limit, false);
  } else if (test == "link_edge_held") {
    test_edge_held(bench, verdict, lock_limit);
  } else if (test == "link_edge_plain") {
    test_edge_plain(bench, verdict, lock_limit);
  } else if (test == "link_header_bubble") {
    test_header_bubble(bench, verdict, lock_limit);
  } else if (test == "link_bank_swap") {
    test_bank_swap(bench, verdict, lock_limit);
  } else if (test == "link_step_adapt") {
    test_step_adapt(bench, verdict, lock_limit);
  } else if (test == "link_mode_change") {
    test_mode_change(bench, verdict, lock_limit, bench.option("strict_commit"));
  } else {
    return false;
  }
  return true;
}
