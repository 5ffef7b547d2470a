// Top-level testbench for tg_top
#include <chrono>

#include "bench.h"
#include "tests_framing.h"
#include "tests_link.h"
#include "tests_parity.h"
#include "tests_recovery.h"
#include "tests_signal.h"
#include "tests_accept.h"
#include "tests_timing.h"

// Clean channel: every bit, no suspect beat
static void test_clean(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  bench.hard_reset();
  verdict.check(bench.program(), "CD bank swap taken");
  bool locked = bench.wait_beat(lock_limit, 0);
  verdict.check(locked, "frame lock (first beat) within the lock limit");
  if (locked) printf("lock: first beat at cycle %lu\n", static_cast<unsigned long>(bench.board.first_beat_cycle));
  bench.run_rest();
  bench.board.print();
  verdict.check(bench.board.complete >= 2, "at least two complete superframes");
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  verdict.check(bench.board.bit_errors == 0, "every payload bit recovered");
  verdict.check(bench.board.suspect_beats == 0, "no suspect beat after lock");
  common_checks(bench, verdict);
}

// Pops the event log until it is empty and returns the number of sequencer state changes
static int drain_events(Bench& bench, bool report) {
  int changes = 0;
  for (int entry = 0; entry < 4 * static_cast<int>(TG_EV_DEPTH); entry++) {
    uint32_t head = bench.apb.read(TG_EV_HEAD);
    if (!(head & TG_EV_HEAD_VALID)) break;
    uint32_t code = head & TG_EV_HEAD_CODE_MASK;
    uint32_t arg = (head >> TG_EV_HEAD_ARG_SHIFT) & TG_EV_HEAD_ARG_MASK;
    if (code != TG_EV_STATE && code != TG_EV_TIMEOUT) continue;
    changes += code == TG_EV_STATE;
    if (report) {
      uint32_t stamp = bench.apb.read(TG_EV_STAMP_LO);
      printf("fallback: event 0x%02x at cycle %u, state %u from %u\n", code, stamp, arg & 0xF, (arg >> 4) & 0xF);
    }
  }
  return changes;
}

// Operating channel: BER within the stated margin of the double-precision model, and on this
// static channel no fallback once the frame has locked
static void test_operating(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  bench.hard_reset();
  verdict.check(bench.program(), "CD bank swap taken");
  bool locked = bench.wait_beat(lock_limit, 0);
  verdict.check(locked, "frame lock (first beat) within the lock limit");
  if (locked) printf("lock: first beat at cycle %lu\n", static_cast<unsigned long>(bench.board.first_beat_cycle));

  // Acquisition events are dropped, every later state change is a fallback. Lock changes of
  // other units can overflow the event log, so STATUS is also polled every 32 cycles, which no
  // fallback state outlasts unseen (each waits at least 64 cycles for its lock).
  uint32_t lost_at_lock = 0;
  int fallbacks = 0;
  int polled_away = 0;
  if (locked) {
    verdict.check((bench.apb.read(kRegStatus) & kStatusStateMask) == TG_SEQ_TRACK, "sequencer in TRACK at the first beat");
    drain_events(bench, false);
    lost_at_lock = bench.apb.read(TG_CNT_EV_LOST);
  }
  uint64_t chunks = 0;
  while (bench.stimulus_left() && !bench.timed_out) {
    bench.run(std::min<uint64_t>(32, bench.stim.cycles - bench.position));
    if (!locked) continue;
    polled_away += (bench.apb.read(kRegStatus) & kStatusStateMask) != TG_SEQ_TRACK;
    if (++chunks % 16 == 0 || !bench.stimulus_left()) fallbacks += drain_events(bench, true);
  }
  bench.board.print();
  if (locked) {
    uint32_t lost = bench.apb.read(TG_CNT_EV_LOST) - lost_at_lock;
    printf("fallbacks after the first beat: %d state changes logged, %d polls outside TRACK, %u events lost\n",
           fallbacks, polled_away, lost);
    verdict.check(fallbacks == 0 && polled_away == 0, "no fallback after the first frame lock");
  }

  auto model = read_key_values("model.txt");
  verdict.check(!model.empty(), "model result (model.txt) present");
  double bits = static_cast<double>(bench.board.bits_checked);
  uint64_t possible = bench.board.complete * kDataBlocks * (bench.stim.ns / 2 - 1) * 2 * bench.stim.bits_per_symbol;
  verdict.check(bits > 0 && bits >= 0.5 * static_cast<double>(possible), "at least half the recovered bits unflagged");
  if (!model.empty() && bits > 0) {
    // Allowed: the BER of a Q-factor 0.5 dB below the model's, plus three standard deviations and three errors
    double q_linear = std::pow(10.0, (model["q_ber_db"] - 0.5) / 20.0);
    double allowed_ber = 0.5 * std::erfc(q_linear / std::sqrt(2.0));
    double allowed = allowed_ber * bits + 3.0 * std::sqrt(allowed_ber * bits) + 3.0;
    double ber = static_cast<double>(bench.board.bit_errors) / bits;
    printf("ber: design %.3e (%lu errors), model %.3e (Q %.2f dB), allowed %.0f errors\n", ber,
           static_cast<unsigned long>(bench.board.bit_errors), model["bit_errors"] / std::max(model["bits"], 1.0),
           model["q_ber_db"], allowed);
    verdict.check(static_cast<double>(bench.board.bit_errors) <= allowed, "BER within the margin of the model");
  }
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  common_checks(bench, verdict);
}

// Releases rst_n twice with an APB read of ID and an ADC vector in the first cycle after it. The
// first read is set up during reset and takes one wait state, the second is set up after it and
// takes none.
static void release_reset_with_access(Bench& bench, Verdict& verdict) {
  uint32_t expected = 0x54470100u | static_cast<uint32_t>(bench.stim.ns & 0xFF);

  // Setup phase in reset
  while (bench.stimulus_left() && !bench.stim.valid(bench.position)) bench.run(1);
  bench.apb.setup(kRegId, false);
  bench.run(1);
  bench.top->rst_n = 1;
  bench.board.flush();
  ApbResult held = bench.apb.access();
  verdict.check(held.done && held.wait_states == 1, "APB access set up in reset takes exactly one wait state");
  verdict.check(held.done && !held.error && held.data == expected, "ID read set up in reset");

  // Setup phase in the first cycle after reset
  bench.top->rst_n = 0;
  bench.run(4);
  while (bench.stimulus_left() && !bench.stim.valid(bench.position)) bench.run(1);
  bench.top->rst_n = 1;
  bench.board.flush();
  ApbResult first = bench.apb.transfer(kRegId, false);
  if (first.wait_states) printf("resets: access after rst_n took %d wait state(s)\n", first.wait_states);
  verdict.check(first.done && first.wait_states == 0, "APB access set up in the first cycle after rst_n completes at once");
  verdict.check(first.done && !first.error && first.data == expected, "ID read in the first cycles after reset");
}

static void test_resets(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  bench.hard_reset();
  bench.program();
  verdict.check(bench.wait_beat(lock_limit, 0), "first lock");
  bench.run(2000);

  // Hard reset in mid-traffic
  bench.top->rst_n = 0;
  bench.run(4);
  release_reset_with_access(bench, verdict);
  verdict.check(bench.apb.read(kRegCtrl) == 0, "CTRL back to 0 after rst_n");
  uint64_t beats = bench.board.beats;
  bench.program();
  verdict.check(bench.wait_beat(lock_limit, beats), "lock again after rst_n");
  bench.run(2000);

  // Soft datapath reset in mid-traffic, then an access and an ADC vector right after it clears
  bench.apb.write(kRegCtrl, kCtrlEnable | kCtrlSoftReset);
  bench.run(64);
  while (bench.stimulus_left() && !bench.stim.valid(bench.position + 2)) bench.run(1);
  bench.apb.write(kRegCtrl, kCtrlEnable);
  verdict.check(bench.apb.read(kRegCtrl) == kCtrlEnable, "CTRL kept through the soft reset");
  verdict.check(bench.apb.read(kRegMode) == static_cast<uint32_t>(bench.stim.mode), "MODE kept through the soft reset");
  beats = bench.board.beats;
  verdict.check(bench.wait_beat(lock_limit, beats), "lock again after the soft reset");

  // Soft reset while a beat is presented with tready low
  bench.ready.set(Ready::held_low);
  uint64_t start = bench.cycle;
  while (!bench.axis.holding() && bench.cycle - start < 4096 && !bench.timed_out) bench.run(1);
  verdict.check(bench.axis.holding(), "a beat presented with tready low");
  if (bench.axis.holding()) {
    Beat held = bench.axis.held_beat();
    bench.apb.write(kRegCtrl, kCtrlEnable | kCtrlSoftReset);
    bench.run(100);
    verdict.check(bench.axis.holding() && bench.axis.held_beat().data == held.data &&
                      bench.axis.held_beat().last == held.last && bench.axis.held_beat().user == held.user,
                  "the presented beat stays unchanged through the soft reset");
    beats = bench.board.beats;
    bench.ready.set(Ready::always);
    bench.run(1);
    verdict.check(bench.board.beats == beats + 1 && bench.last_beat.data == held.data, "the held beat is accepted");
    bench.run(100);
    verdict.check(bench.board.beats == beats + 1, "no new beat while the soft reset is set");
    bench.apb.write(kRegCtrl, kCtrlEnable);
    if (!held.last) {
      bench.run(32);
      verdict.check(bench.board.beats == beats + 2 && bench.last_beat.last && bench.last_beat.user,
                    "a closing beat with tlast and tuser after the soft reset");
    }
  }
  bench.ready.set(Ready::always);
  beats = bench.board.beats;
  verdict.check(bench.wait_beat(lock_limit, beats), "lock again after the soft reset under a held beat");
  bench.board.print();
  common_checks(bench, verdict);
}

// Reset values, access types, refused transfers
static void test_registers(Bench& bench, Verdict& verdict) {
  bench.stream_on = false;
  bench.hard_reset();
  Apb& apb = bench.apb;
  char text[160];
  auto map = register_map(bench.stim.ns);

  // STATUS follows the units from the second cycle after reset, and tg_srcmon reports SRC_OK while idle
  for (const auto& reg : map) {
    if (reg.offset == TG_CYCLE_LO || reg.offset == TG_CYCLE_HI) continue;
    uint32_t expected = reg.offset == kRegStatus ? reg.reset | kStatusSrcOk : reg.reset;
    uint32_t value = apb.read(reg.offset);
    snprintf(text, sizeof(text), "%s reset value 0x%08x, read 0x%08x", reg.name, expected, value);
    verdict.check(value == expected, text);
  }
  verdict.check(bench.top->irq == 0, "irq low after reset");

  for (const auto& reg : map) {
    uint32_t before = reg.access == Access::rp ? 0 : apb.read(reg.offset);
    switch (reg.access) {
      case Access::ro:
      case Access::rp:
        apb.write(reg.offset, 0xFFFFFFFF, true);
        if (reg.access == Access::ro && reg.offset != kRegStatus && reg.offset != TG_CYCLE_HI) {
          snprintf(text, sizeof(text), "%s unchanged by a refused write", reg.name);
          verdict.check(apb.read(reg.offset) == before, text);
        }
        break;
      case Access::rw: {
        if (reg.offset == kRegCtrl) break;
        apb.write(reg.offset, 0xFFFFFFFF);
        uint32_t ones = apb.read(reg.offset);
        apb.write(reg.offset, 0);
        uint32_t zeros = apb.read(reg.offset);
        apb.write(reg.offset, reg.reset);
        snprintf(text, sizeof(text), "%s writable bits 0x%08x, read 0x%08x then 0x%08x", reg.name, reg.mask, ones, zeros);
        verdict.check(ones == reg.mask && zeros == 0, text);
        break;
      }
      case Access::w1c:
        apb.write(reg.offset, 0xFFFFFFFF);
        snprintf(text, sizeof(text), "%s reads 0 after a W1C write", reg.name);
        verdict.check(apb.read(reg.offset) == 0, text);
        break;
      case Access::wp:
        if (reg.offset == kRegCdSwap) break;
        apb.write(reg.offset, reg.mask);
        snprintf(text, sizeof(text), "%s reads 0 after a trigger", reg.name);
        verdict.check(apb.read(reg.offset) == 0, text);
        break;
    }
  }

  // Byte strobes on a writable register
  apb.write(kRegTrLock, 0xFFFFFFFF, false, 0x1);
  verdict.check(apb.read(kRegTrLock) == 0x400080FFu, "TR_LOCK written through byte strobe 0 only");
  apb.write(kRegTrLock, 0x40008000u);

  // Unmapped addresses
  for (uint16_t addr : unmapped_addresses(bench.stim.ns)) {
    apb.read(addr, true);
    apb.write(addr, 0x1, true);
  }
  verdict.check(bench.top->irq == 0, "irq low after the register sweep");

  // Coefficient window: read back, strobes, writes while a swap is pending
  apb.write(kRegCoef + 8, 0x0ABCDEF1u);
  verdict.check(apb.read(kRegCoef + 8) == 0x0ABCDEF1u, "coefficient word reads back (28 bits)");
  apb.write(kRegCoef + 12, 0xF0001234u);
  verdict.check(apb.read(kRegCoef + 12) == 0x00001234u, "coefficient bits 31:28 ignored");
  apb.write(kRegCoef + 8, 0x1, true, 0x3);
  verdict.check(apb.read(kRegCoef + 8) == 0x0ABCDEF1u, "partial-strobe coefficient write refused");

  // Without ADC vectors no CD block ends, so the swap stays pending until the stream starts
  apb.write(kRegCoef, 0x0123456u);
  apb.write(kRegCdSwap, 1);
  uint32_t status = apb.read(kRegStatus);
  verdict.check((status & kStatusSwapPending) != 0, "swap pending while no CD block ends");
  apb.write(kRegCoef, 0x1000, true);
  verdict.check((apb.read(kRegCdSwap) & kSwapPending) != 0, "CD_SWAP reads SWAP_PENDING");
  apb.read(kRegCoef);
  bench.stream_on = true;
  bool taken = false;
  for (int poll = 0; poll < 200 && !taken; poll++) {
    taken = !(apb.read(kRegStatus) & kStatusSwapPending);
    bench.run(4);
  }
  verdict.check(taken, "swap taken at a block boundary");
  verdict.check((apb.read(kRegCdSwap) & kSwapActiveBank) != 0, "CD_SWAP reads ACTIVE_BANK 1 after one swap");
  apb.write(kRegCoef, 0x1000, false);
  verdict.check(apb.read(kRegCoef) == 0x1000, "coefficient write accepted once the swap is taken");

  // Swap back and find the word that the refused write must not have touched
  apb.write(kRegCdSwap, 1);
  taken = false;
  for (int poll = 0; poll < 200 && !taken; poll++) {
    taken = !(apb.read(kRegStatus) & kStatusSwapPending);
    bench.run(4);
  }
  verdict.check(taken && apb.read(kRegCoef) == 0x0123456u, "the write refused during the swap changed nothing");
  common_checks(bench, verdict);
}

// Backpressure inside the contract loses nothing, outside it drops are counted and flagged
static void test_backpressure(Bench& bench, Verdict& verdict, uint64_t lock_limit, bool inside) {
  bench.hard_reset();
  bench.program();
  if (inside) bench.ready.set(Ready::contract);
  bool locked = bench.wait_beat(lock_limit, 0);
  verdict.check(locked, "frame lock (first beat) within the lock limit");
  if (!inside) bench.ready.set(Ready::outside);
  bench.run_rest();
  uint32_t drops = bench.apb.read(kRegCntDrop);
  uint32_t sticky = bench.apb.read(kRegSticky);
  bench.board.print();
  printf("backpressure: tready low %lu cycles, CNT_DROP %u, STICKY 0x%04x\n",
         static_cast<unsigned long>(bench.ready.low_cycles), drops, sticky);
  verdict.check(bench.board.complete >= 2, "at least two complete superframes");
  verdict.check(bench.board.unaligned == 0, "every superframe matches the transmitted one");
  if (inside) {
    verdict.check(drops == 0 && !(sticky & kStickyDrop), "no drop inside the contract");
    verdict.check(bench.board.cut == 0, "no superframe cut inside the contract");
    verdict.check(bench.board.bit_errors == 0, "every payload bit recovered");
  } else {
    verdict.check(drops > 0 && (sticky & kStickyDrop), "drops counted and flagged outside the contract");
    verdict.check(bench.board.cut > 0, "cut superframes closed with tlast and tuser");
  }
  common_checks(bench, verdict);
}

// Programs the block and runs the stimulus with the port checks only
static void test_smoke(Bench& bench, Verdict& verdict) {
  bench.hard_reset();
  bench.program();
  bench.run_rest();
  bench.board.print();
  common_checks(bench, verdict);
}

// The beat log of an earlier run in the same stimulus, through a scoreboard of its own
static Scoreboard& replay(std::unique_ptr<Scoreboard>& board, const Stimulus& stim, const std::vector<Beat>& beats,
                          const std::string& folder) {
  board.reset(new Scoreboard(stim));
  for (const Beat& beat : beats) board->on_beat(beat);
  board->place_unflagged({}, folder);
  return *board;
}

// Self-check of the placement on the beat log of a passing clean run (+beats=FILE, not in the
// run's own folder, because the bench rewrites beats.bin there): the log as written places every
// unflagged beat, and one unflagged beat with one LLR sign flipped, or with the data of the beat
// before it, is caught at its own cycle
static void test_placement_selfcheck(Bench& bench, Verdict& verdict, const std::string& folder,
                                     const std::string& path) {
  const Stimulus& stim = bench.stim;
  size_t bytes = static_cast<size_t>(stim.ns / 2 - 1) * 4;
  std::vector<Beat> beats;
  FILE* file = fopen(path.c_str(), "rb");
  verdict.check(file != nullptr, "beat log present");
  if (!file) return;
  for (;;) {
    Beat beat;
    uint64_t stamp = 0;
    uint8_t flags = 0;
    beat.data.resize(bytes);
    if (fread(&stamp, sizeof(stamp), 1, file) != 1 || fread(&flags, 1, 1, file) != 1 ||
        fread(beat.data.data(), 1, bytes, file) != bytes)
      break;
    beat.cycle = stamp;
    beat.user = flags & 1;
    beat.last = (flags & 2) != 0;
    beat.keep.resize(bytes);
    for (size_t byte = 0; byte < bytes; byte++) beat.keep[byte] = stim.mode == 1 || byte % 2 == 0;
    beats.push_back(beat);
  }
  fclose(file);

  std::unique_ptr<Scoreboard> board;
  Scoreboard& intact = replay(board, stim, beats, folder);
  verdict.check(intact.unflagged > 1000, "the log holds more than 1,000 unflagged beats");
  verdict.check(intact.rate_known && intact.per_beat_bound == 0, "a clean run, where one wrong bit exceeds the per-beat bound");
  verdict.check(intact.strays == 0 && intact.unplaced == 0, "every unflagged beat of the log placed");

  // One unflagged beat in the middle of the run, not the first of its superframe
  size_t chosen = beats.size() / 2;
  while (chosen < beats.size() && (beats[chosen].user || beats[chosen - 1].last)) chosen++;
  verdict.check(chosen < beats.size(), "an unflagged beat to corrupt");
  if (chosen >= beats.size()) return;
  uint64_t cycle = beats[chosen].cycle;
  printf("selfcheck: corrupting the beat at cycle %lu\n", static_cast<unsigned long>(cycle));

  std::vector<Beat> flipped = beats;
  int nibble = flipped[chosen].data[0] & 0xF;
  int value = nibble >= 8 ? nibble - 16 : nibble;
  flipped[chosen].data[0] = static_cast<uint8_t>((flipped[chosen].data[0] & 0xF0) | ((value ? -value : -7) & 0xF));
  Scoreboard& one_bit = replay(board, stim, flipped, folder);
  verdict.check(one_bit.strays == 1 && one_bit.first_stray_cycle == cycle, "one flipped LLR sign caught at its beat");

  std::vector<Beat> slipped = beats;
  slipped[chosen].data = beats[chosen - 1].data;
  Scoreboard& moved = replay(board, stim, slipped, folder);
  verdict.check(moved.strays == 1 && moved.first_stray_cycle == cycle, "the data of the block before caught at its beat");

  // The same with every other beat of its superframe flagged, so that the beat is placed by time
  size_t first = chosen;
  while (first > 0 && !slipped[first - 1].last) first--;
  for (size_t index = first; index < slipped.size() && (index == first || !slipped[index - 1].last); index++)
    if (index != chosen) slipped[index].user = true;
  Scoreboard& timed = replay(board, stim, slipped, folder);
  verdict.check(timed.strays == 1 && timed.first_stray_cycle == cycle && timed.anchors + 1 == intact.anchors,
                "the same caught in a superframe of flagged beats, placed by time");
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test = plusarg_text(context.get(), "test", "clean");
  std::string folder = plusarg_text(context.get(), "stim", ".");
  uint32_t seed = static_cast<uint32_t>(plusarg(context.get(), "seed", 1));
  uint64_t lock_limit = plusarg(context.get(), "lock_limit", 60000);

  Stimulus stim;
  if (!stim.load(folder)) {
    printf("FAIL %s: no stimulus in %s\n", test.c_str(), folder.c_str());
    return 1;
  }
  uint64_t watchdog = plusarg(context.get(), "watchdog", stim.cycles + 4 * lock_limit);
  Bench bench(context.get(), stim, seed, watchdog);
  Verdict verdict;

  auto start = std::chrono::steady_clock::now();
  if (test == "clean") {
    test_clean(bench, verdict, lock_limit);
  } else if (test == "operating") {
    test_operating(bench, verdict, lock_limit);
  } else if (test == "resets") {
    test_resets(bench, verdict, lock_limit);
  } else if (test == "placement_selfcheck") {
    test_placement_selfcheck(bench, verdict, folder, plusarg_text(context.get(), "beats", "beats.bin"));
  } else if (test == "smoke") {
    test_smoke(bench, verdict);
  } else if (test == "registers") {
    test_registers(bench, verdict);
  } else if (test == "backpressure_in") {
    test_backpressure(bench, verdict, lock_limit, true);
  } else if (test == "backpressure_out") {
    test_backpressure(bench, verdict, lock_limit, false);
  } else if (!run_recovery_test(test, bench, verdict, lock_limit) && !run_link_test(test, bench, verdict, lock_limit) &&
             !run_parity_test(test, bench, verdict, lock_limit) && !run_accept_test(test, bench, verdict, lock_limit) &&
             !run_timing_test(test, bench, verdict, lock_limit) && !run_signal_test(test, bench, verdict, lock_limit) &&
             !run_framing_test(test, bench, verdict, lock_limit)) {
    fprintf(stderr, "unknown test %s\n", test.c_str());
    return 2;
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  verdict.check(!bench.timed_out, "finished inside the cycle watchdog");
  verdict.check(context->errorCount() == 0, "no assertion failure");
  printf("rate: %lu cycles in %.2f s, %.0f cycles/s\n", static_cast<unsigned long>(bench.cycle), seconds,
         bench.cycle / std::max(seconds, 1e-9));
  printf("%s %s: %d check(s) failed\n", verdict.failures ? "FAIL" : "PASS", test.c_str(), verdict.failures);
  return verdict.failures ? 1 : 0;
}
