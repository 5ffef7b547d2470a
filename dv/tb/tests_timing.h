// Timing at any polarization state: cold starts and sweeps of rotation or DGD while tracking
#pragma once

#include <algorithm>
#include <climits>
#include <string>
#include <vector>

#include "bench.h"
#include "tests_link.h"
#include "tests_recovery.h"

namespace timing {

using recovery::Link;
using recovery::Placement;
using recovery::Visit;

// Loop frequency and tap centroid, read every 1,024 cycles
class Trace {
 public:
  explicit Trace(Link& link) : link_(link) {}

  void sample() {
    if (link_.bench.cycle < next_) return;
    next_ = link_.bench.cycle + 1024;
    int32_t freq = static_cast<int32_t>(link_.apb.read(TG_MON_TR_FREQ));
    int centroid = static_cast<int8_t>(link_.apb.read(TG_MON_TR) >> TG_MON_TR_CENTROID_SHIFT);
    freq_low_ = std::min(freq_low_, freq);
    freq_high_ = std::max(freq_high_, freq);
    centroid_low_ = std::min(centroid_low_, centroid);
    centroid_high_ = std::max(centroid_high_, centroid);
    if (count_++ % 8 == 0)
      printf("trace: cycle %lu state %s freq %d centroid %d\n", static_cast<unsigned long>(link_.bench.cycle),
             recovery::kStateNames[link_.state()], freq, centroid);
  }

  void print() const {
    printf("trace: %d readings, MON_TR_FREQ %d to %d, centroid %d to %d\n", count_, freq_low_, freq_high_, centroid_low_,
           centroid_high_);
  }

 private:
  Link& link_;
  uint64_t next_ = 0;
  int count_ = 0;
  int32_t freq_low_ = INT32_MAX;
  int32_t freq_high_ = INT32_MIN;
  int centroid_low_ = INT_MAX;
  int centroid_high_ = INT_MIN;
};

// Cold start in a fixed state: TRACK within the lock limit, then held with every bit right
inline void test_cold(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Trace trace(link);
  link.watch = [&] { trace.sample(); };
  recovery::start(link, lock_limit);
  uint64_t track = link.track_after(0);
  link.run_to(recovery::end_of(bench));
  link.watch = nullptr;
  link.finish();
  link.print_logged(0);
  trace.print();

  if (track) printf("cold: TRACK at cycle %lu, lock limit %lu\n", static_cast<unsigned long>(track),
                    static_cast<unsigned long>(lock_limit));
  if (track) verdict.check(link.visits_after(track).empty(), "TRACK held from the first TRACK to the end of the run");
  link.check_state_times(0);
  link.check_flags(0);
  recovery::check_payload(link, true);
}

// A state that moves while the link tracks: no sequencer move, frame and timing lock held, every
// unflagged bit right
inline void test_track(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Placement place;
  uint64_t event = place.at();
  Trace trace(link);
  recovery::start(link, lock_limit);
  link.run_to(event - 256);
  link.mark();
  link.watch = [&] { trace.sample(); };
  link.run_to(recovery::end_of(bench));
  link.watch = nullptr;
  link.finish();
  link.print_logged(link.mark_cycle);
  trace.print();

  for (int index = 0; place.has("at" + std::to_string(index)); index++)
    printf("track: sweep %d from cycle %lu to %lu\n", index, static_cast<unsigned long>(place.at(index)),
           static_cast<unsigned long>(place.end(index)));
  recovery::check_path(link, event, recovery::Expect{});
  verdict.check(link.count_log(recovery::kEvFrameLoss, link.mark_cycle) == 0 && !(link.sticky & TG_STICKY_FRAME_LOSS),
                "frame lock held through the sweep");
  verdict.check(link.count_log(recovery::kEvTimingLost, link.mark_cycle) == 0 && !(link.sticky & TG_STICKY_TIMING_LOSS),
                "timing lock held through the sweep");
  printf("track: %zu suspect beats after the start of the sweep\n", link.suspect_after(link.mark_cycle).size());
  link.check_flags(0);
  recovery::check_payload(link, true);
}

// First STATUS sample with tr_lock in each TIMING visit, 0 for none
struct TimingVisit {
  uint64_t enter;
  uint64_t leave;
  uint64_t lock;
  unsigned next;
};

inline std::vector<TimingVisit> timing_visits(const Link& link) {
  std::vector<TimingVisit> result;
  const std::vector<Visit>& visits = link.visits;
  for (size_t index = 0; index < visits.size(); index++) {
    if (visits[index].state != TG_SEQ_TIMING) continue;
    TimingVisit visit{visits[index].enter, visits[index].leave, 0,
                      index + 1 < visits.size() ? visits[index + 1].state : TG_SEQ_TIMING};
    for (const recovery::Sample& sample : link.samples) {
      if (sample.cycle < visit.enter || (visit.leave && sample.cycle >= visit.leave)) continue;
      if (sample.status & TG_STATUS_TR_LOCK) {
        visit.lock = sample.cycle;
        break;
      }
    }
    result.push_back(visit);
  }
  return result;
}

// Cold start on a static channel in a fixed or drawn state. tr_lock must rise in every TIMING
// visit and stay up to the end apart from cold starts, and the link must reach TRACK in time.
inline void test_timing_lock(Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  Link link(bench, verdict);
  Trace trace(link);
  link.watch = [&] { trace.sample(); };

  // The LLR scale that the model erases at, as in the link tests
  recovery::start(link, lock_limit,
                  [&] { bench.apb.write(TG_DEMAP_CFG, kLlrScale | (8u << TG_DEMAP_CFG_MON_WIN_SHIFT)); });
  uint64_t track = link.track_after(0);
  link.run_to(recovery::end_of(bench));
  link.watch = nullptr;
  link.finish();
  link.print_logged(0);
  trace.print();

  // Every TIMING visit locks and leaves to EQUALIZE, which STATUS can miss when it lasts a cycle
  std::vector<TimingVisit> visits = timing_visits(link);
  uint64_t limit = link.limit(TG_SEQ_TIMING);
  bool passed = !visits.empty();
  for (const TimingVisit& visit : visits) {
    uint64_t leave = visit.leave ? visit.leave : bench.cycle;
    printf("timing: TIMING from cycle %lu to %lu, tr_lock %s%lu cycles in, then %s\n",
           static_cast<unsigned long>(visit.enter), static_cast<unsigned long>(leave), visit.lock ? "" : "never, ",
           static_cast<unsigned long>((visit.lock ? visit.lock : leave) - visit.enter),
           visit.leave ? recovery::kStateNames[visit.next] : "end of run");
    passed = passed && visit.lock && visit.leave && visit.next != TG_SEQ_COLD &&
             visit.leave - visit.enter <= limit + recovery::kSlack;
  }
  char text[160];
  snprintf(text, sizeof(text), "tr_lock in every TIMING visit, left by the lock within the TIMING time of %lu cycles",
           static_cast<unsigned long>(limit));
  verdict.check(passed, text);

  // No drop of tr_lock after its first rise, a cold start and its TIMING visit excepted
  uint64_t first_lock = 0;
  for (const TimingVisit& visit : visits)
    if (!first_lock) first_lock = visit.lock;
  bool restarting = false;
  int drops = 0;
  for (const recovery::Sample& sample : link.samples) {
    if (!first_lock || sample.cycle <= first_lock) continue;
    unsigned state = recovery::state_of(sample.status);
    bool locked = (sample.status & TG_STATUS_TR_LOCK) != 0;
    if (state == TG_SEQ_COLD) restarting = true;
    if (restarting) {
      restarting = !(locked && state == TG_SEQ_TIMING);
      continue;
    }
    if (!locked && drops++ < 5)
      fprintf(stderr, "timing: tr_lock low at cycle %lu in %s\n", static_cast<unsigned long>(sample.cycle),
              recovery::kStateNames[state]);
  }
  size_t cold = 0;
  size_t holdover = 0;
  for (const Visit& visit : link.visits_after(first_lock)) {
    cold += visit.state == TG_SEQ_COLD;
    holdover += visit.state == TG_SEQ_HOLDOVER;
  }

  // A cold start restarts tg_tr, and the lock that falls with it is logged as a loss as well
  std::vector<Visit> logged = link.logged_visits(0);
  size_t lost = 0;
  for (const recovery::LogEntry& entry : link.log) {
    if (entry.code != recovery::kEvTimingLost || entry.cycle <= first_lock) continue;
    bool restart = false;
    for (const Visit& visit : logged)
      restart = restart || (visit.state == TG_SEQ_COLD && entry.cycle + 4 >= visit.enter &&
                            (!visit.leave || entry.cycle <= visit.leave + 4));
    printf("timing: timing-loss event at cycle %lu%s\n", static_cast<unsigned long>(entry.cycle),
           restart ? " (cold start)" : "");
    lost += !restart;
  }
  printf("timing: first tr_lock at cycle %lu, then %d STATUS samples without it, %zu timing-loss events outside a "
         "cold start, %zu HOLDOVER, %zu cold starts\n",
         static_cast<unsigned long>(first_lock), drops, lost, holdover, cold);
  verdict.check(first_lock && drops == 0 && lost == 0 && holdover == 0,
                "no timing loss after the first timing lock (STATUS, event log, no HOLDOVER)");

  if (track) printf("timing: TRACK at cycle %lu, lock limit %lu\n", static_cast<unsigned long>(track),
                    static_cast<unsigned long>(lock_limit));
  if (track) verdict.check(link.visits_after(track).empty(), "TRACK held from the first TRACK to the end of the run");
  link.check_state_times(0);
  link.check_flags(0);
  bench.board.print();
  common_checks(bench, verdict);
}

}  // namespace timing

// Runs the named test and returns true, or returns false when the name is not one of these
inline bool run_timing_test(const std::string& test, Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  if (test == "pol_cold") {
    timing::test_cold(bench, verdict, lock_limit);
  } else if (test == "pol_timing") {
    timing::test_timing_lock(bench, verdict, lock_limit);
  } else if (test == "pol_track") {
    timing::test_track(bench, verdict, lock_limit);
  } else {
    return false;
  }
  return true;
}
