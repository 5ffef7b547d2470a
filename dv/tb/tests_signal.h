// Inputs without a symbol clock, the warm restart at half-symbol DGD and the clip counter
#pragma once

#include <algorithm>
#include <string>
#include <vector>

#include "bench.h"
#include "tests_recovery.h"

namespace signal_tests {

using recovery::Link;
using recovery::Placement;
using recovery::Sample;
using recovery::Visit;
using recovery::kStateNames;

// A warm restart may raise the timing lock only 256 vectors after the freewheel ends. The log
// stamps a state change two cycles after the sequencer makes it, and the command and the lock
// each pass a register on the way, so a lock on time can read a few vectors short.
constexpr uint64_t kWarmVectors = 256;
constexpr uint64_t kStampDelay = 2;
constexpr uint64_t kWarmSlack = 4;

inline bool timing_locked(const Sample& sample) { return (sample.status & TG_STATUS_TR_LOCK) != 0; }

// Cycles at which STATUS first shows TR_LOCK after a sample without it
inline std::vector<uint64_t> lock_rises(const Link& link, uint64_t after) {
  std::vector<uint64_t> rises;
  bool locked = true;
  for (const Sample& sample : link.samples) {
    if (sample.cycle <= after) continue;
    if (timing_locked(sample) && !locked) rises.push_back(sample.cycle);
    locked = timing_locked(sample);
  }
  return rises;
}

inline uint64_t vectors_between(const Bench& bench, uint64_t from, uint64_t to) {
  uint64_t count = 0;
  for (uint64_t cycle = from; cycle < to && cycle < bench.stim.cycles; cycle++) count += bench.stim.valid(cycle);
  return count;
}

// Cycles at which LOS_HOLD was left, the end of each freewheel command
inline std::vector<uint64_t> hold_exits(const std::vector<Visit>& logged) {
  std::vector<uint64_t> exits;
  for (size_t i = 0; i + 1 < logged.size(); i++)
    if (logged[i].state == TG_SEQ_LOS_HOLD) exits.push_back(logged[i + 1].enter);
  return exits;
}

// Every timing lock after the event rises on the returning signal and at least 256 vectors after
// the freewheel that came before it
inline void check_warm_rises(Link& link, const std::vector<Visit>& logged, uint64_t back) {
  std::vector<uint64_t> exits = hold_exits(logged);
  int early = 0;
  int before_signal = 0;
  for (uint64_t rise : lock_rises(link, link.mark_cycle)) {
    uint64_t exit = 0;
    for (uint64_t candidate : exits)
      if (candidate <= rise) exit = candidate;
    uint64_t vectors = exit ? vectors_between(link.bench, exit - kStampDelay, rise) : 0;
    printf("warm: TR_LOCK seen at cycle %lu, %lu vectors after LOS_HOLD ended at %lu, signal back at %lu\n",
           static_cast<unsigned long>(rise), static_cast<unsigned long>(vectors), static_cast<unsigned long>(exit),
           static_cast<unsigned long>(back));
    before_signal += rise < back;
    early += exit != 0 && vectors + kWarmSlack < kWarmVectors;
  }
  link.verdict.check(before_signal == 0, "no timing lock before the signal returns");
  link.verdict.check(early == 0, "no timing lock within 256 vectors of the end of LOS_HOLD");
}

// CW tones with receiver noise from the start: no timing lock, and the sequencer never passes TIMING
inline void test_no_clock(Bench& bench, Verdict& verdict) {
  Link link(bench, verdict);
  bench.hard_reset();
  link.calibrate();
  verdict.check(bench.program(), "CD bank swap taken");
  uint64_t enable = bench.cycle;
  link.run_to(recovery::end_of(bench));
  link.finish();
  link.print_logged(0);

  std::vector<uint64_t> rises = lock_rises(link, 0);
  uint64_t timing = 0;
  for (const Visit& visit : link.logged_visits(0))
    if (visit.state == TG_SEQ_TIMING && !timing) timing = visit.enter;
  printf("no_clock: ENABLE at cycle %lu, first TIMING at %lu\n", static_cast<unsigned long>(enable),
         static_cast<unsigned long>(timing));
  if (!rises.empty())
    printf("no_clock: TR_LOCK first seen at cycle %lu, %lu cycles after ENABLE, %zu rises\n",
           static_cast<unsigned long>(rises[0]), static_cast<unsigned long>(rises[0] - enable), rises.size());
  verdict.check(rises.empty(), "TR_LOCK never set");
  verdict.check(link.count_log(recovery::kEvTimingLost, 0) == 0 && !(link.sticky & TG_STICKY_TIMING_LOSS),
                "no timing lock lost (none was gained)");

  bool beyond = false;
  for (const Visit& visit : link.visits_after(0)) beyond = beyond || visit.state > TG_SEQ_TIMING;
  for (const Visit& visit : link.logged_visits(0)) beyond = beyond || visit.state > TG_SEQ_TIMING;
  verdict.check(!beyond, "the sequencer never passes TIMING");

  // The run must hold a whole TIMING visit, or the first check proves little
  bool whole = false;
  for (const Visit& visit : link.logged_visits(0))
    whole = whole || (visit.state == TG_SEQ_TIMING && visit.leave &&
                      visit.leave - visit.enter + recovery::kSlack >= link.limit(TG_SEQ_TIMING));
  verdict.check(whole, "one TIMING visit lasts its whole timeout");
  verdict.check(bench.board.beats == 0, "no beat");
  link.check_state_times(0);
  common_checks(bench, verdict);
}

// Loss of signal, then noise at the signal's level that ends it, then quiet lanes and the signal
inline void test_noise_los(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  Placement noise("substitute.txt");
  uint64_t event = place.at(place.lasting());
  uint64_t back = place.end(place.lasting());
  recovery::start(link, lock_limit);
  link.run_to(event - 256);
  link.mark();
  link.run_to(recovery::end_of(bench));
  link.finish();

  bool complete = false;
  std::vector<Visit> logged = link.logged_visits(link.mark_cycle, &complete);
  link.print_logged(link.mark_cycle);
  printf("noise_los: signal lost at %lu, noise from %lu to %lu, signal back at %lu\n", static_cast<unsigned long>(event),
         static_cast<unsigned long>(noise.at()), static_cast<unsigned long>(noise.end()),
         static_cast<unsigned long>(back));
  verdict.check(complete, "the event log holds every state change after the event");
  verdict.check(!logged.empty() && logged[0].state == TG_SEQ_LOS_HOLD, "LOS_HOLD is the first move");

  // LOS_HOLD must have ended on the noise, or the noise checks nothing
  bool ended_on_noise = false;
  for (uint64_t exit : hold_exits(logged)) ended_on_noise = ended_on_noise || (exit > noise.at() && exit < noise.end());
  verdict.check(ended_on_noise, "LOS_HOLD ends while the lanes carry noise");

  bool passed = false;
  for (const Visit& visit : logged)
    if (visit.enter < back) passed = passed || (visit.state != TG_SEQ_LOS_HOLD && visit.state != TG_SEQ_TIMING);
  verdict.check(!passed, "the sequencer does not pass TIMING before the signal returns");
  check_warm_rises(link, logged, back);

  bool cold = false;
  for (const Visit& visit : logged) cold = cold || visit.state == TG_SEQ_COLD;
  verdict.check(!cold, "no cold start");
  uint64_t track = link.track_after(back);
  verdict.check(track != 0, "TRACK again after the signal returns");
  if (track) {
    printf("noise_los: TRACK %lu cycles after the signal returned\n", static_cast<unsigned long>(track - back));
    verdict.check(track <= back + 10000, "TRACK within 10,000 cycles of the signal's return");
  }
  link.open_error_window(track);
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  recovery::check_payload(link, false);
}

// Warm restart at half-symbol DGD: the timing lock that rises on the returning signal holds, and
// the link reaches TRACK without a cold start
inline void test_los_warm_dgd(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at(place.lasting());
  uint64_t back = place.end(place.lasting());
  recovery::start(link, lock_limit);

  // A slow acquisition would meet the loss before TRACK and be taken for a failed restart
  verdict.check(bench.cycle + 256 <= event, "TRACK reached at least 256 cycles before the signal is lost");
  link.run_to(event - 256);
  link.mark();
  link.run_to(recovery::end_of(bench));
  link.finish();

  bool complete = false;
  std::vector<Visit> logged = link.logged_visits(link.mark_cycle, &complete);
  link.print_logged(link.mark_cycle);
  printf("los_dgd: signal lost at %lu, back at %lu\n", static_cast<unsigned long>(event), static_cast<unsigned long>(back));
  verdict.check(complete, "the event log holds every state change after the event");
  verdict.check(!logged.empty() && logged[0].state == TG_SEQ_LOS_HOLD, "LOS_HOLD is the first move");
  verdict.check(logged.size() > 1 && logged[1].state == TG_SEQ_TIMING, "a warm restart from TIMING follows LOS_HOLD");
  for (const Visit& visit : logged)
    if (visit.leave)
      printf("los_dgd: %s from %lu for %lu cycles\n", kStateNames[visit.state], static_cast<unsigned long>(visit.enter),
             static_cast<unsigned long>(visit.leave - visit.enter));

  bool cold = false;
  bool holdover = false;
  uint64_t track = 0;
  for (const Visit& visit : logged) {
    cold = cold || visit.state == TG_SEQ_COLD;
    holdover = holdover || visit.state == TG_SEQ_HOLDOVER;
    if (visit.state == TG_SEQ_TRACK && !track) track = visit.enter;
  }
  verdict.check(!cold, "no cold start after the loss of signal");
  verdict.check(!holdover, "no HOLDOVER after the loss of signal");
  uint64_t exit = logged.size() > 1 ? logged[1].enter : bench.cycle;
  verdict.check(link.count_log(recovery::kEvTimingLost, exit) == 0, "no timing lock lost after LOS_HOLD ends");
  verdict.check(track != 0, "TRACK again after the signal returns");
  if (track) {
    printf("los_dgd: TRACK %lu cycles after the signal returned\n", static_cast<unsigned long>(track - back));
    verdict.check(track <= back + 10000, "warm restart reaches TRACK within 10,000 cycles of the signal's return");
    uint64_t polled = link.track_after(back);
    verdict.check(polled && link.visits_after(polled).empty(), "TRACK held to the end of the run");
  }
  check_warm_rises(link, logged, back);
  link.open_error_window(track);
  link.check_state_times(link.mark_cycle);
  link.check_flags(0);
  recovery::check_payload(link, false);
}

// Clipped samples placed by the channel generator: CNT_CLIP steps by the number placed in each
// vector, whether an idle cycle follows it or not
inline void test_clip_count(Bench& bench, Verdict& verdict) {
  const Stimulus& stim = bench.stim;
  auto placed = read_key_values("clips.txt");
  int events = static_cast<int>(placed["clips"]);
  verdict.check(events > 0, "clip placements (clips.txt) present");
  std::vector<std::pair<uint64_t, uint32_t>> clips;
  for (int index = 0; index < events; index++)
    clips.push_back({static_cast<uint64_t>(placed["row" + std::to_string(index)]),
                     static_cast<uint32_t>(placed["count" + std::to_string(index)])});
  std::sort(clips.begin(), clips.end());

  // The stimulus itself: limits only where placed, idle data not counted
  auto limits = [&](uint64_t row) {
    uint32_t count = 0;
    for (int lane = 0; lane < 4; lane++)
      for (int sample = 0; sample < stim.ns; sample++) {
        uint8_t code = stim.lane(row, lane)[sample];
        count += code == 0x7F || code == 0x80;
      }
    return count;
  };
  uint64_t in_valid = 0;
  uint64_t in_idle = 0;
  for (uint64_t row = 0; row < stim.cycles; row++) (stim.valid(row) ? in_valid : in_idle) += limits(row);
  uint64_t total = 0;
  bool match = true;
  for (const auto& clip : clips) {
    total += clip.second;
    match = match && stim.valid(clip.first) && limits(clip.first) == clip.second;
  }
  printf("clip: %lu samples at a limit in valid vectors, %lu placed, %lu in idle cycles\n",
         static_cast<unsigned long>(in_valid), static_cast<unsigned long>(total), static_cast<unsigned long>(in_idle));
  verdict.check(match && in_valid == total, "the stimulus has limit samples only where placed");

  bench.hard_reset();
  verdict.check(bench.program(), "CD bank swap taken");
  uint64_t first = clips.empty() ? 0 : clips[0].first;
  verdict.check(bench.position + 64 < first, "the first placement follows the set-up");
  uint32_t counted = bench.apb.read(TG_CNT_CLIP);
  verdict.check(counted == 0, "CNT_CLIP is 0 before the first placement");
  int wrong = 0;
  for (const auto& clip : clips) {
    if (bench.position + 64 < clip.first) bench.run(clip.first - 64 - bench.position);
    uint32_t before = bench.apb.read(TG_CNT_CLIP);
    bench.run(clip.first + 64 - bench.position);
    uint32_t after = bench.apb.read(TG_CNT_CLIP);
    bool idle_next = !stim.valid(clip.first + 1);
    printf("clip: vector at cycle %lu%s with %u samples at a limit, CNT_CLIP %u to %u\n",
           static_cast<unsigned long>(clip.first), idle_next ? " (idle cycle next)" : "", clip.second, before, after);
    wrong += after - before != clip.second;
  }
  bench.run_rest();
  uint32_t final_count = bench.apb.read(TG_CNT_CLIP);
  printf("clip: CNT_CLIP %u at the end, %lu placed\n", final_count, static_cast<unsigned long>(total));
  verdict.check(wrong == 0, "CNT_CLIP steps by the number of samples at a limit in each vector");
  verdict.check(final_count == total, "CNT_CLIP equals the samples placed at a limit over the run");
  verdict.check(bench.apb.read(TG_STICKY) & TG_STICKY_CLIP, "STICKY.CLIP set");
  common_checks(bench, verdict);
}

}  // namespace signal_tests

// Runs the named test and returns true, or returns false when the name is not one of these
inline bool run_signal_test(const std::string& test, Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  if (test == "tr_no_clock") {
    signal_tests::test_no_clock(bench, verdict);
  } else if (test == "tr_noise_los") {
    signal_tests::test_noise_los(bench, verdict, lock_limit);
  } else if (test == "los_warm_dgd") {
    signal_tests::test_los_warm_dgd(bench, verdict, lock_limit);
  } else if (test == "clip_count") {
    signal_tests::test_clip_count(bench, verdict);
  } else {
    return false;
  }
  return true;
}
