// Detection and recovery tests: one event on a locked link, then the fallback it must cause
#pragma once

#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace recovery {

const char* const kStateNames[TG_SEQ_STATES] = {"IDLE",  "COLD",  "SETTLE", "TIMING",   "EQUALIZE",
                                                "SOURCE", "COARSE", "FINE",  "PHASE",    "HUNT",
                                                "TRACK", "HOLDOVER", "LOS_HOLD", "Y_RESTART", "REHUNT"};
const uint32_t kTimeoutReset[TG_SEQ_STATES] = {1, 1, 256, 256, 512, 32, 64, 256, 64, 64, 256, 32, 1024, 256, 64};

// STATUS is sampled every few cycles, so a state's measured length can be off by one gap each way
constexpr uint64_t kSlack = 16;

constexpr uint8_t kEvTimeout = 0x0D;
constexpr uint8_t kEvState = 0x01;
constexpr uint8_t kEvLosOn = 0x02;
constexpr uint8_t kEvLosOff = 0x03;
constexpr uint8_t kEvTimingLost = 0x04;
constexpr uint8_t kEvSourceLoss = 0x05;
constexpr uint8_t kEvDisagree = 0x06;
constexpr uint8_t kEvFrameLock = 0x07;
constexpr uint8_t kEvFrameLoss = 0x08;
constexpr uint8_t kEvSlip = 0x09;
constexpr uint8_t kEvLocks = 0x0F;

// Register defaults used by the tests
constexpr uint32_t kMimoCtrlReset = 24u | (64u << 8) | (0x0C00u << 16);
constexpr uint32_t kFoeCfgReset = 6u | (8u << 8);
constexpr uint32_t kTrLockReset = 0x8000u | (0x4000u << 16);
constexpr uint32_t kCprCfgReset = 8u | (13491u << 16);
constexpr uint32_t kIngLosReset = 0x1000u | (16u << 16);
constexpr uint32_t kFoeKappaReset = 16763;

struct LogEntry {
  uint8_t code;
  uint16_t arg;
  uint64_t cycle;
};

struct Sample {
  uint64_t cycle;
  uint32_t status;
};

struct Visit {
  unsigned state;
  uint64_t enter;
  uint64_t leave;
};

struct BeatRecord {
  uint64_t cycle;
  bool user;
  bool last;
  int index;
  std::vector<uint8_t> data;
};

inline bool down(uint32_t status) { return (status & TG_STATUS_LOCK_DOWN) != 0; }
inline unsigned state_of(uint32_t status) { return status & TG_STATUS_SEQ_STATE_MASK; }

// The link as software sees it: STATUS on most accesses, the event FIFO on the rest, every beat
class Link {
 public:
  Link(Bench& bench, Verdict& verdict) : bench(bench), verdict(verdict), apb(bench.apb) {
    std::copy(kTimeoutReset, kTimeoutReset + TG_SEQ_STATES, timeouts);
    bench.beat_hook = [this](const Beat& beat) { on_beat(beat); };
  }

  // Cycle counter against testbench cycles, read once after the reset
  void calibrate() {
    uint64_t setup = bench.cycle;
    uint32_t count = apb.read(TG_CYCLE_LO);
    offset_ = static_cast<int64_t>(setup) - static_cast<int64_t>(count);
  }

  void set_timeout(unsigned state, uint32_t units) {
    timeouts[state] = units;
    uint16_t address = TG_SEQ_TIMEOUT(state / 2);
    uint32_t word = apb.read(address);
    word = state % 2 ? (word & 0xFFFFu) | (units << 16) : (word & 0xFFFF0000u) | (units & 0xFFFFu);
    apb.write(address, word);
  }

  void configure(uint16_t address, uint32_t value, bool commit = true) {
    apb.write(address, value);
    if (commit) apb.write(TG_COMMIT, 1);
  }

  uint64_t limit(unsigned state) const { return 64ull * std::max<uint32_t>(timeouts[state], 1); }

  // STATUS and the event FIFO alternate, so STATUS is sampled at least every six cycles
  void poll() {
    for (int i = 0; i < 3; i++) {
      sample_status();
      read_event();
    }
    if (watch) watch();
  }

  bool running() const { return !bench.timed_out && bench.stimulus_left(); }

  void run_to(uint64_t cycle) {
    while (running() && bench.cycle < cycle) poll();
  }

  bool run_until(const std::function<bool()>& done, uint64_t cycles) {
    uint64_t end = bench.cycle + cycles;
    while (running() && bench.cycle < end) {
      poll();
      if (done()) return true;
    }
    return false;
  }

  unsigned state() const { return samples.empty() ? 0 : state_of(samples.back().status); }
  uint32_t status() const { return samples.empty() ? 0 : samples.back().status; }

  bool acquire(uint64_t lock_limit) {
    bool locked = run_until([this] { return state() == TG_SEQ_TRACK; }, lock_limit);
    verdict.check(locked, "sequencer reaches TRACK within the lock limit");
    if (locked) printf("link: TRACK at cycle %lu\n", static_cast<unsigned long>(bench.cycle));
    if (!locked) print_logged(0);
    return locked;
  }

  // Snapshot of counters taken at the event, with the sticky flags cleared
  void mark() {
    mark_cycle = bench.cycle;
    slips = apb.read(TG_CNT_SLIP);
    colds = apb.read(TG_CNT_COLD);
    timeouts_counted = apb.read(TG_CNT_TIMEOUT);
    lost = apb.read(TG_CNT_EV_LOST);
    apb.write(TG_STICKY, TG_STICKY_ALL);
    hypothesis_ = (status() >> TG_STATUS_FRM_HYPOTHESIS_SHIFT) & TG_STATUS_FRM_HYPOTHESIS_MASK;
    char text[120];
    snprintf(text, sizeof(text), "link in TRACK with every lock up when the event starts (STATUS 0x%08x)", status());
    verdict.check(state() == TG_SEQ_TRACK && !down(status()), text);
  }

  // Counters and sticky flags read while the stimulus still runs
  void finish() {
    sticky = apb.read(TG_STICKY);
    slips = apb.read(TG_CNT_SLIP) - slips;
    colds = apb.read(TG_CNT_COLD) - colds;
    timeouts_counted = apb.read(TG_CNT_TIMEOUT) - timeouts_counted;
    lost = apb.read(TG_CNT_EV_LOST) - lost;
    printf("link: since the event STICKY 0x%04x, slips %u, cold starts %u, timeouts %u, events lost %u\n", sticky, slips,
           colds, timeouts_counted, lost);
    printf("link: frame hypothesis %u at the event, %u at the end\n", hypothesis_,
           (status() >> TG_STATUS_FRM_HYPOTHESIS_SHIFT) & TG_STATUS_FRM_HYPOTHESIS_MASK);
    print_path(mark_cycle);
    print_log(mark_cycle);
  }

  // States as the event log shows them. Each entry names the state left and the state entered, so
  // a state shorter than the STATUS polling gap still shows, and a lost entry breaks the chain.
  std::vector<Visit> logged_visits(uint64_t after, bool* complete = nullptr) const {
    std::vector<Visit> result;
    bool chain = true;
    for (const LogEntry& entry : log) {
      if (entry.code != kEvState || entry.cycle <= after) continue;
      unsigned previous = (entry.arg >> 4) & 0xF;
      if (!result.empty()) {
        chain = chain && result.back().state == previous;
        result.back().leave = entry.cycle;
      }
      result.push_back({static_cast<unsigned>(entry.arg & 0xF), entry.cycle, 0});
    }
    if (complete) *complete = chain;
    return result;
  }

  void print_logged(uint64_t after) const {
    bool complete = false;
    std::vector<Visit> logged = logged_visits(after, &complete);
    printf("link: states logged after cycle %lu%s:", static_cast<unsigned long>(after), complete ? "" : " (chain broken)");
    int shown = 0;
    for (const Visit& visit : logged) {
      if (shown++ == 40) {
        printf(" ...");
        break;
      }
      printf(" %s@%lu", kStateNames[visit.state], static_cast<unsigned long>(visit.enter));
    }
    printf("\n");
  }

  // Entries and cycles per state, from the STATUS samples
  void print_state_summary(uint64_t after) const {
    uint64_t entries[TG_SEQ_STATES] = {};
    uint64_t cycles[TG_SEQ_STATES] = {};
    for (const Visit& visit : visits_after(after)) {
      entries[visit.state]++;
      cycles[visit.state] += (visit.leave ? visit.leave : bench.cycle) - visit.enter;
    }
    printf("link: time in each state after cycle %lu (entries, cycles):", static_cast<unsigned long>(after));
    for (unsigned state = 0; state < TG_SEQ_STATES; state++)
      if (entries[state])
        printf(" %s %lu %lu", kStateNames[state], static_cast<unsigned long>(entries[state]),
               static_cast<unsigned long>(cycles[state]));
    printf("\n");
  }

  std::vector<Visit> visits_after(uint64_t cycle) const {
    std::vector<Visit> result;
    for (const Visit& visit : visits)
      if (visit.enter > cycle) result.push_back(visit);
    return result;
  }

  // States entered after a cycle up to and including the next TRACK
  std::vector<unsigned> path_after(uint64_t cycle) const {
    std::vector<unsigned> path;
    for (const Visit& visit : visits_after(cycle)) {
      path.push_back(visit.state);
      if (visit.state == TG_SEQ_TRACK) break;
    }
    return path;
  }

  uint64_t track_after(uint64_t cycle) const {
    for (const Visit& visit : visits_after(cycle))
      if (visit.state == TG_SEQ_TRACK) return visit.enter;
    return 0;
  }

  void print_path(uint64_t cycle) const {
    printf("link: states after cycle %lu:", static_cast<unsigned long>(cycle));
    int shown = 0;
    for (const Visit& visit : visits_after(cycle)) {
      if (shown++ == 40) {
        printf(" ...");
        break;
      }
      printf(" %s@%lu", kStateNames[visit.state], static_cast<unsigned long>(visit.enter));
    }
    printf("\n");
  }

  // Log entries after a cycle, slips left out
  void print_log(uint64_t after, int limit = 48) const {
    int shown = 0;
    for (const LogEntry& entry : log) {
      if (entry.cycle <= after || entry.code == kEvSlip) continue;
      if (shown++ == limit) break;
      if (entry.code == kEvState)
        printf("log: %lu state %s -> %s\n", static_cast<unsigned long>(entry.cycle), kStateNames[(entry.arg >> 4) & 0xF],
               kStateNames[entry.arg & 0xF]);
      else
        printf("log: %lu code 0x%02x arg 0x%04x\n", static_cast<unsigned long>(entry.cycle), entry.code, entry.arg);
    }
  }

  size_t count_log(uint8_t code, uint64_t after, int arg = -1) const {
    size_t count = 0;
    for (const LogEntry& entry : log)
      if (entry.code == code && entry.cycle > after && (arg < 0 || entry.arg == arg)) count++;
    return count;
  }

  // Every state other than IDLE and TRACK leaves within its programmed time
  void check_state_times(uint64_t after) {
    int late = 0;
    for (const Visit& visit : visits_after(after)) {
      if (visit.state == TG_SEQ_IDLE || visit.state == TG_SEQ_TRACK) continue;
      uint64_t leave = visit.leave ? visit.leave : bench.cycle;
      if (leave - visit.enter > limit(visit.state) + kSlack) {
        if (late++ < 5)
          fprintf(stderr, "link: %s entered at %lu lasted %lu cycles, timeout %lu\n", kStateNames[visit.state],
                  static_cast<unsigned long>(visit.enter), static_cast<unsigned long>(leave - visit.enter),
                  static_cast<unsigned long>(limit(visit.state)));
      }
    }
    verdict.check(late == 0, "every state left within its timeout");
  }

  // A beat must carry tuser whenever STATUS shows a lock down in its cycle. Between two STATUS
  // samples the lock state is taken as known only when both show the same state with a lock down.
  void check_flags(uint64_t after) {
    uint64_t checked = 0;
    uint64_t missing = 0;
    for (const BeatRecord& beat : beats) {
      if (beat.cycle < after) continue;
      auto it = std::lower_bound(samples.begin(), samples.end(), beat.cycle,
                                 [](const Sample& sample, uint64_t cycle) { return sample.cycle < cycle; });
      bool known = false;
      if (it != samples.end() && it->cycle == beat.cycle) {
        known = down(it->status);
      } else if (it != samples.end() && it != samples.begin()) {
        const Sample& before = *(it - 1);
        known = down(before.status) && down(it->status) && state_of(before.status) == state_of(it->status) &&
                state_of(it->status) != TG_SEQ_TRACK;
      }
      if (!known) continue;
      checked++;
      if (!beat.user) {
        if (missing++ < 5)
          fprintf(stderr, "link: beat at cycle %lu left without tuser while a lock was down (STATUS 0x%08x at %lu)\n",
                  static_cast<unsigned long>(beat.cycle), it->status, static_cast<unsigned long>(it->cycle));
      }
    }
    printf("link: %lu beats left while a lock was down, %lu of them unflagged\n", static_cast<unsigned long>(checked),
           static_cast<unsigned long>(missing));
    verdict.check(missing == 0, "no beat leaves unflagged while a lock is down");
  }

  std::vector<const BeatRecord*> suspect_after(uint64_t after) const {
    std::vector<const BeatRecord*> result;
    for (const BeatRecord& beat : beats)
      if (beat.cycle >= after && beat.user) result.push_back(&beat);
    return result;
  }

  // Payload errors counted by the scoreboard on superframes that end after the first tlast after a cycle
  void open_error_window(uint64_t cycle) { window_start_ = cycle; }

  uint64_t errors_in_window() const { return in_window(bench.board.bit_errors, &Tally::errors); }
  uint64_t unaligned_in_window() const { return in_window(bench.board.unaligned, &Tally::unaligned); }
  uint64_t suspect_in_window() const { return in_window(bench.board.suspect_beats, &Tally::suspect); }

  // Bits of one polarization on every complete superframe after a cycle, flagged beats included
  uint64_t polarization_errors(int pol, uint64_t after, uint64_t* superframes) const {
    const Stimulus& stim = bench.stim;
    int nsym = stim.ns / 2;
    uint64_t total = 0;
    int guess = -1;
    *superframes = 0;
    std::vector<const BeatRecord*> frame;
    for (const BeatRecord& beat : beats) {
      if (beat.cycle < after) continue;
      if (beat.index == 0) frame.clear();
      frame.push_back(&beat);
      if (!beat.last) continue;
      if (frame.size() != kDataBlocks || beat.data.empty()) continue;
      auto errors = [&](int superframe) {
        uint64_t count = 0;
        for (int block = 0; block < kDataBlocks; block++) {
          for (int symbol = 0; symbol < nsym - 1; symbol++) {
            const std::vector<uint8_t>& data = frame[block]->data;
            int field = data[symbol * 4 + pol * 2] | (data[symbol * 4 + pol * 2 + 1] << 8);
            uint8_t sent = stim.payload_bits(superframe, block * (nsym - 1) + symbol, pol);
            for (int bit = 0; bit < stim.bits_per_symbol; bit++) {
              int nibble = (field >> (4 * bit)) & 0xF;
              int value = nibble >= 8 ? nibble - 16 : nibble;
              if (value == 0 || (value < 0) != (((sent >> bit) & 1) != 0)) count++;
            }
          }
        }
        return count;
      };
      uint64_t best = ~0ull;
      if (guess >= 0 && guess < stim.superframes) best = errors(guess);
      if (best != 0) {
        for (int candidate = 0; candidate < stim.superframes; candidate++) {
          uint64_t count = errors(candidate);
          if (count < best) {
            best = count;
            guess = candidate;
          }
        }
      }
      guess++;
      total += best;
      (*superframes)++;
    }
    return total;
  }

  Bench& bench;
  Verdict& verdict;
  Apb& apb;
  uint32_t timeouts[TG_SEQ_STATES];
  std::vector<Sample> samples;
  std::vector<Visit> visits;
  std::vector<LogEntry> log;
  std::vector<BeatRecord> beats;
  std::function<void()> watch;
  bool keep_data = false;
  uint64_t mark_cycle = 0;
  uint32_t sticky = 0;
  uint32_t slips = 0;
  uint32_t colds = 0;
  uint32_t timeouts_counted = 0;
  uint32_t lost = 0;

 private:
  void sample_status() {
    uint64_t setup = bench.cycle;
    uint32_t value = apb.read(kRegStatus);

    // STATUS shows the unit outputs of the cycle before the setup phase
    uint64_t cycle = setup - 1;
    samples.push_back({cycle, value});
    unsigned state = state_of(value);
    if (visits.empty() || visits.back().state != state) {
      if (!visits.empty()) visits.back().leave = cycle;
      visits.push_back({state, cycle, 0});
    }
  }

  bool read_event() {
    uint32_t head = apb.read(TG_EV_HEAD);
    if (!(head & TG_EV_HEAD_VALID)) return false;
    uint32_t stamp = apb.read(TG_EV_STAMP_LO);
    log.push_back({static_cast<uint8_t>(head & TG_EV_HEAD_CODE_MASK),
                   static_cast<uint16_t>((head >> TG_EV_HEAD_ARG_SHIFT) & TG_EV_HEAD_ARG_MASK),
                   static_cast<uint64_t>(static_cast<int64_t>(stamp) + offset_)});
    return true;
  }

  void on_beat(const Beat& beat) {
    BeatRecord record{beat.cycle, beat.user, beat.last, index_, {}};
    if (keep_data) record.data = beat.data;
    beats.push_back(std::move(record));
    index_ = beat.last ? 0 : index_ + 1;
    if (beat.last) tallies_.push_back({beat.cycle, bench.board.bit_errors, bench.board.unaligned, bench.board.suspect_beats});
  }

  struct Tally {
    uint64_t cycle;
    uint64_t errors;
    uint64_t unaligned;
    uint64_t suspect;
  };

  uint64_t in_window(uint64_t now, uint64_t Tally::*field) const {
    if (!window_start_) return now;
    for (const Tally& tally : tallies_)
      if (tally.cycle >= window_start_) return now - tally.*field;
    return 0;
  }

  int64_t offset_ = 0;
  uint32_t hypothesis_ = 0;
  int index_ = 0;
  uint64_t window_start_ = 0;
  std::vector<Tally> tallies_;
};

// Event placement written by the channel generator
struct Placement {
  std::map<std::string, double> values;
  explicit Placement(const char* path = "events.txt") : values(read_key_values(path)) {}
  bool has(const std::string& key) const { return values.count(key) != 0; }
  uint64_t at(int index = 0) const { return get("at", index); }

  // The first event with an end, a loss of signal for example
  int lasting() const {
    for (int index = 0; has("at" + std::to_string(index)); index++)
      if (has("end" + std::to_string(index))) return index;
    return 0;
  }
  uint64_t end(int index = 0) const { return get("end", index); }
  uint64_t get(const std::string& key, int index) const {
    auto it = values.find(key + std::to_string(index));
    return it == values.end() ? 0 : static_cast<uint64_t>(it->second);
  }
};

// The fallback an event must cause
struct Expect {
  std::set<unsigned> first;
  std::set<unsigned> allowed;
  bool cold = false;
  uint64_t recover_limit = 0;
};

inline std::string names(const std::vector<unsigned>& path) {
  std::string text;
  for (unsigned state : path) text += std::string(text.empty() ? "" : " ") + kStateNames[state];
  return text.empty() ? "none" : text;
}

// Sequencer path after the event: first move, states passed, cold start or not, back in TRACK
inline uint64_t check_path(Link& link, uint64_t event, const Expect& expect) {
  std::vector<unsigned> path = link.path_after(link.mark_cycle);
  std::string text = "fallback path " + names(path);
  printf("link: %s\n", text.c_str());
  if (expect.first.empty()) {
    link.verdict.check(path.empty(), (text + ", expected no sequencer move").c_str());
    return 0;
  }
  link.verdict.check(!path.empty() && expect.first.count(path[0]), (text + ", first move not the expected one").c_str());
  bool inside = true;
  bool cold = false;
  for (unsigned state : path) {
    cold = cold || state == TG_SEQ_COLD;
    if (!expect.cold && state != TG_SEQ_TRACK && !expect.allowed.count(state)) inside = false;
  }
  link.verdict.check(inside, (text + ", passes a state further back than the failed stage").c_str());
  link.verdict.check(cold == expect.cold, (text + (expect.cold ? ", no cold start" : ", unexpected cold start")).c_str());
  uint64_t track = link.track_after(link.mark_cycle);
  link.verdict.check(track != 0, "back in TRACK after the event");
  link.verdict.check(!track || link.visits_after(track).empty(), "TRACK held after the recovery");
  if (track && expect.recover_limit) {
    char line[120];
    snprintf(line, sizeof(line), "back in TRACK %lu cycles after the event, limit %lu",
             static_cast<unsigned long>(track - std::min(track, event)), static_cast<unsigned long>(expect.recover_limit));
    printf("link: %s\n", line);
    link.verdict.check(track <= event + expect.recover_limit, line);
  }
  return track;
}

inline void check_payload(Link& link, bool whole_run) {
  Bench& bench = link.bench;
  bench.board.print();
  if (whole_run) {
    link.verdict.check(bench.board.bit_errors == 0, "every unflagged payload bit recovered");
    link.verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
    common_checks(bench, link.verdict);
    return;
  }
  printf("link: after recovery %lu bit errors on unflagged beats, %lu unaligned superframes, %lu suspect beats\n",
         static_cast<unsigned long>(link.errors_in_window()), static_cast<unsigned long>(link.unaligned_in_window()),
         static_cast<unsigned long>(link.suspect_in_window()));
  common_checks(bench, link.verdict);

  // On a channel where the model itself errs, the window may hold what the model allows over the
  // whole run, and on a clean channel nothing
  char text[160];
  snprintf(text, sizeof(text), "unflagged payload bits recovered after recovery (%lu wrong, the model allows %.0f)",
           static_cast<unsigned long>(link.errors_in_window()), bench.board.placed_errors_allowed());
  link.verdict.check(static_cast<double>(link.errors_in_window()) <= bench.board.placed_errors_allowed(), text);
  link.verdict.check(link.unaligned_in_window() == 0, "every superframe after recovery matches the transmitted one");
}

// Register settings of the case (registers.txt, by name), each committed
inline void apply_case_registers(Link& link) {
  for (const auto& setting : read_key_values("registers.txt")) {
    bool known = false;
    for (const RegisterSpec& spec : register_map(link.bench.stim.ns)) {
      if (setting.first != spec.name) continue;
      link.configure(spec.offset, static_cast<uint32_t>(setting.second));
      known = true;
    }
    link.verdict.check(known, ("case register " + setting.first + " is in the register map").c_str());
  }
}

inline void start(Link& link, uint64_t lock_limit, const std::function<void()>& setup = nullptr) {
  link.bench.hard_reset();
  link.calibrate();
  apply_case_registers(link);
  if (setup) setup();
  link.verdict.check(link.bench.program(), "CD bank swap taken");
  link.acquire(lock_limit);
}

// Settle margin at the end: counters are read before the stimulus runs out and the locks drop
inline uint64_t end_of(const Bench& bench) { return bench.stim.cycles - 512; }

// Quarter-turn step on one polarization: corrected in place, only the beats of the data blocks
// within one pilot after the step or two pilots before it flagged (the block that holds it, the
// block after it and the two blocks before it)
inline void test_slip(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  int block = static_cast<int>(place.get("block", 0));
  start(link, lock_limit);
  link.run_to(event);
  link.mark();
  link.run_to(end_of(bench));
  link.finish();

  check_path(link, event, Expect{});
  auto flagged = link.suspect_after(link.mark_cycle);
  printf("slip: step in block %d, %zu suspect beats after the event\n", block, flagged.size());
  for (const BeatRecord* beat : flagged)
    printf("slip: suspect beat at cycle %lu, block %d\n", static_cast<unsigned long>(beat->cycle), beat->index + 1);
  std::vector<int> expected;
  for (int neighbor = block - 2; neighbor <= block + 1; neighbor++) {
    int data_block = (neighbor + kDataBlocks + 1) % (kDataBlocks + 1);
    if (data_block != 0) expected.push_back(data_block);
  }
  bool as_expected = flagged.size() == expected.size();
  for (size_t index = 0; as_expected && index < flagged.size(); index++)
    as_expected = flagged[index]->index + 1 == expected[index];
  verdict.check(as_expected, "exactly the beats of the data blocks around the step and holding it flagged");
  verdict.check(!flagged.empty() && flagged[0]->cycle < event + 1024, "the flagged beats follow the step");
  if (block == 0) {
    verdict.check(link.slips == 0 && !(link.sticky & TG_STICKY_SLIP), "a step inside the header counts no slip");
  } else {
    verdict.check(link.slips == 1, "CNT_SLIP counts one slip");
    verdict.check(link.sticky & TG_STICKY_SLIP, "STICKY.SLIP set");
    verdict.check(link.count_log(kEvSlip, link.mark_cycle) == 1 || link.lost, "one slip event logged");
  }
  verdict.check(link.count_log(kEvFrameLoss, link.mark_cycle) == 0 && !(link.sticky & TG_STICKY_FRAME_LOSS),
                "frame lock held");
  link.check_flags(0);
  check_payload(link, true);
}

// Frame lost by corrupted known symbols or a dropped symbol: re-hunt with the equalizer held
inline void test_frame_loss(Bench& bench, Verdict& verdict, uint64_t lock_limit, bool whole_run) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  std::set<int> centroids;
  start(link, lock_limit);
  link.run_to(event - 256);
  link.mark();
  link.watch = [&] {
    if (link.state() == TG_SEQ_REHUNT) centroids.insert(static_cast<int8_t>(link.apb.read(TG_MON_TR) >> 16));
  };
  link.run_to(event + 4096);
  link.watch = nullptr;
  link.open_error_window(link.track_after(link.mark_cycle));
  link.run_to(end_of(bench));
  link.finish();

  check_path(link, event, Expect{{TG_SEQ_REHUNT}, {TG_SEQ_REHUNT}, false, 4096});
  link.check_state_times(link.mark_cycle);
  bool mimo_held = true;
  for (const Sample& sample : link.samples)
    if (sample.cycle > link.mark_cycle && !(sample.status & TG_STATUS_MIMO_LOCK)) mimo_held = false;
  for (const LogEntry& entry : link.log)
    if (entry.code == kEvLocks && entry.cycle > link.mark_cycle && !(entry.arg & 1)) mimo_held = false;
  verdict.check(mimo_held, "tg_mimo lock never drops");

  // The register map has no tap read-back; the centroid monitor is taken from a tap snapshot
  printf("frame_loss: %zu distinct centroid values read during REHUNT\n", centroids.size());
  verdict.check(centroids.size() == 1, "tap centroid unchanged while the frame is re-hunted");
  verdict.check(link.sticky & TG_STICKY_FRAME_LOSS, "STICKY.FRAME_LOSS set");
  verdict.check(link.sticky & TG_STICKY_FRAME_LOCK, "STICKY.FRAME_LOCK set again");
  verdict.check(link.colds == 0 && link.timeouts_counted == 0, "no cold start and no timeout");
  verdict.check(link.count_log(kEvFrameLoss, link.mark_cycle) >= 1 || link.lost, "frame loss logged");
  link.check_flags(0);
  check_payload(link, whole_run);
}

// Frequency step beyond the disagreement bound: a new coarse estimate, nothing further back
inline void test_disagree(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  start(link, lock_limit);
  link.run_to(event - 256);
  link.mark();
  link.run_to(event + 8192);
  link.open_error_window(link.track_after(link.mark_cycle));
  link.run_to(end_of(bench));
  link.finish();

  std::set<unsigned> carrier = {TG_SEQ_COARSE, TG_SEQ_FINE, TG_SEQ_PHASE, TG_SEQ_HUNT, TG_SEQ_REHUNT};
  check_path(link, event, Expect{{TG_SEQ_COARSE, TG_SEQ_PHASE, TG_SEQ_REHUNT}, carrier, false, 8192});
  std::vector<unsigned> path = link.path_after(link.mark_cycle);
  verdict.check(std::find(path.begin(), path.end(), TG_SEQ_COARSE) != path.end(), "a new coarse estimate is taken");
  bool fine_lost = false;
  for (const LogEntry& entry : link.log)
    if (entry.code == kEvLocks && entry.cycle > link.mark_cycle && !(entry.arg & 4)) fine_lost = true;
  printf("disagree: STICKY.DISAGREE %d, fine lock lost %d\n", (link.sticky & TG_STICKY_DISAGREE) != 0, fine_lost);
  verdict.check((link.sticky & TG_STICKY_DISAGREE) || fine_lost, "disagreement or fine lock loss flagged");
  verdict.check(link.colds == 0, "no cold start");
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  check_payload(link, false);
}

// Slow drift across more than the bound, followed by the fine loop: nothing happens
inline void test_drift(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  start(link, lock_limit);
  link.run_to(event - 256);
  link.mark();
  link.run_to(end_of(bench));
  link.finish();

  check_path(link, event, Expect{});
  verdict.check(!(link.sticky & TG_STICKY_DISAGREE) && link.count_log(kEvDisagree, link.mark_cycle) == 0,
                "no disagreement raised");
  verdict.check(link.suspect_after(link.mark_cycle).empty(), "no suspect beat during the drift");
  printf("drift: MON_FOE_FREQ 0x%08x at the end\n", bench.apb.read(TG_MON_FOE_FREQ));
  link.check_flags(0);
  check_payload(link, true);
}

// Windows of 32 vectors declare a source loss within about 160 cycles, well before the frame's
// loss count runs out, so the test sees the source row and not the frame row.
inline void source_setup(Link& link) {
  link.configure(TG_SRC_CFG, 5u | (128u << 8) | (4u << 16), false);
  link.configure(TG_FRM_CFG, 3u | (3u << 8) | (15u << 12), false);
}

// Y output taken over by the X source: Y restart only, X untouched, every beat flagged meanwhile
inline void test_source_loss(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  link.keep_data = true;
  start(link, lock_limit, [&] { source_setup(link); });
  link.run_to(event - 256);
  link.mark();
  link.run_to(event + 8192);
  link.open_error_window(link.track_after(link.mark_cycle));
  link.run_to(end_of(bench));
  link.finish();

  std::set<unsigned> warm = {TG_SEQ_Y_RESTART, TG_SEQ_SOURCE, TG_SEQ_FINE, TG_SEQ_PHASE, TG_SEQ_HUNT};
  check_path(link, event, Expect{{TG_SEQ_Y_RESTART}, warm, false, 8192});
  std::vector<unsigned> path = link.path_after(link.mark_cycle);
  verdict.check(std::count(path.begin(), path.end(), TG_SEQ_Y_RESTART) == 1, "exactly one Y restart");
  verdict.check(link.sticky & TG_STICKY_SRC_LOSS, "STICKY.SRC_LOSS set");
  verdict.check(link.count_log(kEvSourceLoss, link.mark_cycle) >= 1 || link.lost, "source loss logged");
  verdict.check(link.colds == 0, "no cold start");

  // X keeps its taps, so its bits stay right on every beat, flagged or not
  uint64_t superframes = 0;
  uint64_t x_errors = link.polarization_errors(0, link.mark_cycle, &superframes);
  printf("source_loss: X errors %lu over %lu complete superframes, flagged beats included\n",
         static_cast<unsigned long>(x_errors), static_cast<unsigned long>(superframes));
  verdict.check(superframes > 0 && x_errors == 0, "X polarization right on every beat through the Y restart");
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  check_payload(link, false);
}

// A source loss that comes back at once: the row repeats up to its limit, then a cold start
inline void test_escalation(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  uint32_t limit = 3;
  start(link, lock_limit, [&] {
    source_setup(link);
    link.set_timeout(TG_SEQ_SOURCE, 8);
  });
  link.run_to(event - 256);
  link.mark();
  link.run_to(end_of(bench));
  link.finish();

  int restarts = 0;
  bool cold = false;
  bool track_between = false;
  uint64_t cold_cycle = 0;
  for (const Visit& visit : link.visits_after(link.mark_cycle)) {
    if (visit.state == TG_SEQ_COLD) {
      cold = true;
      cold_cycle = visit.enter;
      break;
    }
    restarts += visit.state == TG_SEQ_Y_RESTART;
    track_between = track_between || (restarts && visit.state == TG_SEQ_TRACK);
  }
  link.print_path(link.mark_cycle);
  printf("escalation: %d Y restarts before the cold start, limit %u\n", restarts, limit);
  verdict.check(cold, "a cold start follows the repeated source loss");
  verdict.check(restarts == static_cast<int>(limit) + 1, "Y restarts up to the limit plus the MUCMA run");
  verdict.check(!track_between, "no TRACK between the repeated Y restarts");
  size_t early_timeouts = 0;
  for (const LogEntry& entry : link.log)
    early_timeouts += entry.code == kEvTimeout && entry.cycle > link.mark_cycle && entry.cycle <= cold_cycle + kSlack;
  verdict.check(cold_cycle && early_timeouts == 0, "the cold start is an escalation, not a timeout");
  verdict.check(link.track_after(cold_cycle) != 0, "TRACK again after the cold start");
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  link.open_error_window(link.track_after(cold_cycle));
  check_payload(link, false);
}

// Clock step beyond the loop's reach: holdover, its timeout, then cold acquisition
inline void test_timing_loss(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  start(link, lock_limit);
  link.run_to(event - 256);

  // tg_mimo loses its lock on a sliding clock sooner than tg_tr does, and its row goes cold at
  // once. The threshold is raised until the cold start so that the timing row is the one tested.
  link.configure(TG_MIMO_CTRL, (kMimoCtrlReset & 0xFFFFu) | (0xFFFFu << 16));
  link.mark();
  bool restored = false;
  link.watch = [&] {
    if (!restored && link.state() == TG_SEQ_COLD) {
      restored = true;
      link.configure(TG_MIMO_CTRL, kMimoCtrlReset);
    }
  };
  link.run_to(end_of(bench));
  link.watch = nullptr;
  link.finish();

  std::vector<Visit> visits = link.visits_after(link.mark_cycle);
  size_t holdover = visits.size();
  for (size_t i = 0; i < visits.size(); i++)
    if (visits[i].state == TG_SEQ_HOLDOVER) {
      holdover = i;
      break;
    }
  verdict.check(holdover < visits.size(), "HOLDOVER entered on the timing loss");
  if (holdover < visits.size()) {
    bool earlier_cold = false;
    for (size_t i = 0; i < holdover; i++) earlier_cold = earlier_cold || visits[i].state == TG_SEQ_COLD;
    verdict.check(!earlier_cold, "no cold start before the holdover");
    const Visit& hold = visits[holdover];
    uint64_t length = (hold.leave ? hold.leave : bench.cycle) - hold.enter;
    printf("timing_loss: HOLDOVER at %lu for %lu cycles, timeout %lu\n", static_cast<unsigned long>(hold.enter),
           static_cast<unsigned long>(length), static_cast<unsigned long>(link.limit(TG_SEQ_HOLDOVER)));
    verdict.check(holdover + 1 < visits.size() && visits[holdover + 1].state == TG_SEQ_COLD,
                  "HOLDOVER leaves to COLD");
    verdict.check(length + kSlack >= link.limit(TG_SEQ_HOLDOVER) && length <= link.limit(TG_SEQ_HOLDOVER) + kSlack,
                  "HOLDOVER lasts its timeout");
    verdict.check(link.count_log(kEvTimeout, link.mark_cycle, TG_SEQ_HOLDOVER) == 1 || link.lost,
                  "HOLDOVER timeout logged");
    uint64_t track = link.track_after(hold.enter);
    verdict.check(track != 0, "TRACK again after the clock returns");
    link.open_error_window(track);
  }
  verdict.check(link.sticky & TG_STICKY_TIMING_LOSS, "STICKY.TIMING_LOSS set");
  verdict.check(link.sticky & TG_STICKY_TIMEOUT, "STICKY.TIMEOUT set");
  verdict.check(link.colds >= 1 && link.timeouts_counted >= 1, "CNT_COLD and CNT_TIMEOUT count the cold start");
  link.print_path(link.mark_cycle);
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  check_payload(link, false);
}

// Loss of signal: taps held, a warm restart first, then cold only if the warm one fails
inline void test_los(Bench& bench, Verdict& verdict, uint64_t lock_limit, bool expect_cold, bool projections) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at(place.lasting());
  uint64_t back = place.end(place.lasting());
  std::set<int> centroids;
  start(link, lock_limit, [&] {
    link.set_timeout(TG_SEQ_LOS_HOLD, 4096);
    link.set_timeout(TG_SEQ_TIMING, 64);
  });
  link.run_to(event - 256);
  link.mark();

  // The determinant detector relocks on the changed channel from the held state, so the cold
  // case cuts the warm TIMING to 128 cycles, below the 256 vectors after the freewheel that tg_tr
  // needs at least to relock. The cold start then runs with the TIMING time of 64 units again.
  enum { kWaitHold, kWarm, kCold } steer = kWaitHold;
  link.watch = [&] {
    unsigned state = link.state();
    if (state == TG_SEQ_LOS_HOLD && link.bench.cycle < back)
      centroids.insert(static_cast<int8_t>(link.apb.read(TG_MON_TR) >> 16));
    if (!expect_cold) return;
    if (steer == kWaitHold && state == TG_SEQ_LOS_HOLD) {
      steer = kWarm;
      link.set_timeout(TG_SEQ_TIMING, 2);
      link.apb.write(TG_COMMIT, 1);
    } else if (steer == kWarm && state == TG_SEQ_COLD) {
      steer = kCold;
      link.set_timeout(TG_SEQ_TIMING, 64);
      link.apb.write(TG_COMMIT, 1);
    }
  };
  link.run_to(end_of(bench));
  link.watch = nullptr;
  link.finish();

  std::vector<Visit> visits = link.visits_after(link.mark_cycle);
  printf("los: signal back at cycle %lu\n", static_cast<unsigned long>(back));
  verdict.check(!visits.empty() && visits[0].state == TG_SEQ_LOS_HOLD, "LOS_HOLD is the first move");

  // TIMING can last less than a STATUS poll, so the order of states is taken from the event log
  bool complete = false;
  std::vector<Visit> logged = link.logged_visits(link.mark_cycle, &complete);
  link.print_logged(link.mark_cycle);
  verdict.check(complete, "the event log holds every state change after the event");
  auto hold = std::find_if(logged.begin(), logged.end(), [](const Visit& visit) { return visit.state == TG_SEQ_LOS_HOLD; });
  if (hold != logged.end() && hold + 1 != logged.end())
    printf("los: %s entered at %lu after LOS_HOLD, left at %lu\n", kStateNames[(hold + 1)->state],
           static_cast<unsigned long>((hold + 1)->enter), static_cast<unsigned long>((hold + 1)->leave));
  verdict.check(hold != logged.end() && hold + 1 != logged.end() && (hold + 1)->state == TG_SEQ_TIMING,
                "a warm restart from TIMING follows LOS_HOLD");
  if (expect_cold) {
    bool timed_out = hold != logged.end() && hold + 1 != logged.end() && hold + 2 != logged.end() &&
                     (hold + 1)->state == TG_SEQ_TIMING && (hold + 2)->state == TG_SEQ_COLD &&
                     (hold + 1)->leave - (hold + 1)->enter + kSlack >= 128 &&
                     (hold + 1)->leave - (hold + 1)->enter <= 128 + kSlack;
    verdict.check(timed_out, "the warm TIMING leaves to COLD at its timeout of 128 cycles");
  }
  printf("los: %zu distinct centroid values read during LOS_HOLD\n", centroids.size());
  verdict.check(centroids.size() == 1, "tap centroid unchanged while the signal is lost");
  bool cold = false;
  uint64_t track = 0;
  for (const Visit& visit : visits) {
    if (visit.state == TG_SEQ_TRACK) {
      track = visit.enter;
      break;
    }
    cold = cold || visit.state == TG_SEQ_COLD;
  }
  for (const Visit& visit : logged) {
    if (visit.state == TG_SEQ_TRACK) break;
    cold = cold || visit.state == TG_SEQ_COLD;
  }
  if (!projections) verdict.check(cold == expect_cold, expect_cold ? "the warm restart fails and a cold one follows" : "no cold start");
  verdict.check(track != 0, "TRACK again after the signal returns");
  if (track) {
    printf("los: TRACK %lu cycles after the signal returned\n", static_cast<unsigned long>(track - back));
    if (!expect_cold && !projections) verdict.check(track <= back + 10000, "warm restart reaches TRACK within 10,000 cycles");
  }
  verdict.check(link.sticky & TG_STICKY_LOS, "STICKY.LOS set");
  verdict.check((link.count_log(kEvLosOn, link.mark_cycle) >= 1 && link.count_log(kEvLosOff, link.mark_cycle) >= 1) ||
                    link.lost,
                "loss of signal logged on and off");
  link.open_error_window(track);
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  check_payload(link, false);
}

// A state entered by a fallback and held past its programmed time leaves to COLD
inline void test_fallback_timeout(Bench& bench, Verdict& verdict, uint64_t lock_limit, unsigned state, uint32_t units,
                                  const std::function<void(Link&)>& setup = nullptr,
                                  const std::function<void(Link&)>& during = nullptr) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  start(link, lock_limit, [&] {
    link.set_timeout(state, units);
    if (setup) setup(link);
  });
  link.run_to(event - 256);
  link.mark();
  if (during) link.watch = [&] { during(link); };
  link.run_to(end_of(bench));
  link.watch = nullptr;
  link.finish();

  std::vector<Visit> visits = link.visits_after(link.mark_cycle);
  auto it = std::find_if(visits.begin(), visits.end(), [&](const Visit& visit) { return visit.state == state; });
  char text[120];
  snprintf(text, sizeof(text), "%s entered", kStateNames[state]);
  verdict.check(it != visits.end(), text);
  if (it != visits.end()) {
    uint64_t length = (it->leave ? it->leave : bench.cycle) - it->enter;
    printf("timeout: %s for %lu cycles, timeout %lu\n", kStateNames[state], static_cast<unsigned long>(length),
           static_cast<unsigned long>(link.limit(state)));
    snprintf(text, sizeof(text), "%s leaves to COLD at its timeout", kStateNames[state]);
    verdict.check(it + 1 != visits.end() && (it + 1)->state == TG_SEQ_COLD && length + kSlack >= link.limit(state) &&
                      length <= link.limit(state) + kSlack,
                  text);
    verdict.check(link.count_log(kEvTimeout, link.mark_cycle, state) == 1 || link.lost, "timeout logged with its state");
    verdict.check(link.track_after(it->enter) != 0, "TRACK again after the event");
    link.open_error_window(link.track_after(it->enter));
  }
  verdict.check(link.sticky & TG_STICKY_TIMEOUT, "STICKY.TIMEOUT set");
  verdict.check(link.timeouts_counted >= 1, "CNT_TIMEOUT counts the timeout");
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  check_payload(link, false);
}

// Cold start on a clock far outside the loop's range: TIMING times out to COLD on every attempt
inline void test_timing_timeout(Bench& bench, Verdict& verdict) {
  Link link(bench, verdict);
  bench.hard_reset();
  link.calibrate();
  link.set_timeout(TG_SEQ_TIMING, 16);
  verdict.check(bench.program(), "CD bank swap taken");
  link.run_to(end_of(bench));
  link.finish();

  int attempts = 0;
  int good = 0;
  std::vector<Visit> visits = link.visits_after(0);
  for (size_t i = 0; i + 1 < visits.size(); i++) {
    if (visits[i].state != TG_SEQ_TIMING) continue;
    attempts++;
    uint64_t length = visits[i].leave - visits[i].enter;
    printf("timeout: TIMING at %lu for %lu cycles, then %s\n", static_cast<unsigned long>(visits[i].enter),
           static_cast<unsigned long>(length), kStateNames[visits[i + 1].state]);
    good += visits[i + 1].state == TG_SEQ_COLD && length + kSlack >= link.limit(TG_SEQ_TIMING) &&
            length <= link.limit(TG_SEQ_TIMING) + kSlack;
  }
  verdict.check(attempts >= 4, "at least four timing attempts, one per detector mode");
  verdict.check(good == attempts, "every TIMING attempt leaves to COLD at its timeout");
  verdict.check(link.count_log(kEvTimeout, 0, TG_SEQ_TIMING) >= static_cast<size_t>(attempts) || link.lost,
                "every timing timeout logged");
  verdict.check(link.timeouts_counted >= static_cast<uint32_t>(attempts), "CNT_TIMEOUT counts them");
  verdict.check(bench.board.beats == 0, "no beat leaves without TRACK");
  link.check_state_times(0);
  common_checks(bench, verdict);
}

// One register setting per acquisition stage that keeps the stage from locking
struct Blocker {
  unsigned state;
  uint16_t address;
  uint32_t value;
  uint32_t reset;
};

inline void test_timeouts(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  bench.hard_reset();
  link.calibrate();
  verdict.check(bench.program(), "CD bank swap taken");
  link.acquire(lock_limit);

  const std::vector<Blocker> blockers = {
      {TG_SEQ_SETTLE, TG_ING_LOS, 0xFFFFu | (16u << 16), kIngLosReset},
      {TG_SEQ_EQUALIZE, TG_MIMO_CTRL, kMimoCtrlReset & 0xFFFFu, kMimoCtrlReset},
      {TG_SEQ_FINE, TG_FOE_KAPPA, 0, kFoeKappaReset},
      {TG_SEQ_PHASE, TG_CPR_CFG, 8u | (0xFFFFu << 16), kCprCfgReset},
      {TG_SEQ_HUNT, TG_FRM_CFG, 0xFFu | (3u << 8) | (4u << 12), 3u | (3u << 8) | (4u << 12)},
  };
  for (const Blocker& blocker : blockers) {
    const char* name = kStateNames[blocker.state];
    link.apb.write(kRegCtrl, 0);
    link.configure(blocker.address, blocker.value, false);

    // Fine loop frozen as well, so that a residual offset keeps it unlocked
    if (blocker.state == TG_SEQ_FINE) link.configure(TG_FOE_CFG, 6u | (31u << 8), false);
    link.set_timeout(blocker.state, 16);
    link.apb.write(TG_COMMIT, 1);
    uint32_t counted = link.apb.read(TG_CNT_TIMEOUT);
    uint64_t begin = bench.cycle;
    link.apb.write(kRegCtrl, kCtrlEnable);

    bool timed = link.run_until(
        [&] {
          for (const Visit& visit : link.visits_after(begin))
            if (visit.state == blocker.state && visit.leave) return true;
          return false;
        },
        lock_limit);
    char text[120];
    snprintf(text, sizeof(text), "%s entered and left before the lock limit", name);
    verdict.check(timed, text);
    std::vector<Visit> visits = link.visits_after(begin);
    auto it = std::find_if(visits.begin(), visits.end(), [&](const Visit& visit) { return visit.state == blocker.state; });
    if (timed && it != visits.end()) {
      uint64_t length = it->leave - it->enter;
      link.run_to(bench.cycle + 64);
      printf("timeouts: %s for %lu cycles, timeout %lu, then %s\n", name, static_cast<unsigned long>(length),
             static_cast<unsigned long>(link.limit(blocker.state)),
             it + 1 != visits.end() ? kStateNames[(it + 1)->state] : "?");
      snprintf(text, sizeof(text), "%s leaves to COLD exactly at its timeout", name);
      verdict.check(it + 1 != visits.end() && (it + 1)->state == TG_SEQ_COLD && length + kSlack >= link.limit(blocker.state) &&
                        length <= link.limit(blocker.state) + kSlack,
                    text);
      snprintf(text, sizeof(text), "%s timeout logged and counted", name);
      verdict.check(link.count_log(kEvTimeout, begin, blocker.state) >= 1 && link.apb.read(TG_CNT_TIMEOUT) > counted, text);
    }
    link.check_state_times(begin);
    link.print_log(begin, 24);
    link.apb.write(kRegCtrl, 0);
    link.configure(blocker.address, blocker.reset, false);
    if (blocker.state == TG_SEQ_FINE) link.configure(TG_FOE_CFG, kFoeCfgReset, false);
    link.set_timeout(blocker.state, kTimeoutReset[blocker.state]);
    link.apb.write(TG_COMMIT, 1);
    if (!link.running()) break;
  }
  verdict.check(link.apb.read(TG_STICKY) & TG_STICKY_TIMEOUT, "STICKY.TIMEOUT set");
  link.check_flags(0);
  common_checks(bench, verdict);
}

}  // namespace recovery

// Runs the named test and returns true, or returns false when the name is not one of these
inline bool run_recovery_test(const std::string& test, Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  using namespace recovery;
  if (test == "slip") {
    test_slip(bench, verdict, lock_limit);
  } else if (test == "frame_loss") {
    test_frame_loss(bench, verdict, lock_limit, false);
  } else if (test == "frame_loss_header") {
    test_frame_loss(bench, verdict, lock_limit, true);
  } else if (test == "disagree") {
    test_disagree(bench, verdict, lock_limit);
  } else if (test == "drift") {
    test_drift(bench, verdict, lock_limit);
  } else if (test == "source_loss") {
    test_source_loss(bench, verdict, lock_limit);
  } else if (test == "escalation") {
    test_escalation(bench, verdict, lock_limit);
  } else if (test == "timing_loss") {
    test_timing_loss(bench, verdict, lock_limit);
  } else if (test == "los_warm") {
    test_los(bench, verdict, lock_limit, false, false);
  } else if (test == "los_cold") {
    test_los(bench, verdict, lock_limit, true, false);
  } else if (test == "los_dgd") {
    test_los(bench, verdict, lock_limit, false, true);
  } else if (test == "timeout_rehunt") {
    test_fallback_timeout(bench, verdict, lock_limit, TG_SEQ_REHUNT, 16);
  } else if (test == "timeout_los_hold") {
    test_fallback_timeout(bench, verdict, lock_limit, TG_SEQ_LOS_HOLD, 16);
  } else if (test == "timeout_coarse") {
    test_fallback_timeout(bench, verdict, lock_limit, TG_SEQ_COARSE, 4);
  } else if (test == "timeout_y_restart") {
    // tg_mimo's lock threshold goes to 0 as the Y restart starts, so the restart cannot finish
    bool blocked = false;
    bool restored = false;
    test_fallback_timeout(bench, verdict, lock_limit, TG_SEQ_Y_RESTART, 16, source_setup, [&](Link& link) {
      if (!blocked && link.state() == TG_SEQ_Y_RESTART) {
        blocked = true;
        link.configure(TG_MIMO_CTRL, kMimoCtrlReset & 0xFFFFu);
      } else if (blocked && !restored && link.state() == TG_SEQ_COLD) {
        restored = true;
        link.configure(TG_MIMO_CTRL, kMimoCtrlReset);
      }
    });
  } else if (test == "timeout_timing") {
    test_timing_timeout(bench, verdict);
  } else if (test == "timeouts") {
    test_timeouts(bench, verdict, lock_limit);
  } else {
    return false;
  }
  return true;
}
