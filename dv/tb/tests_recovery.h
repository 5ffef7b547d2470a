// Detection and recovery tests: one event on a locked link, then the fallback it must cause
#pragma once

#include <string>

#include "bench.h"

// Runs the named test and returns true, or returns false when the name is not one of these
inline bool run_recovery_test(const std::string& test, Bench& bench, Verdict& verdict, uint64_t lock_limit) {
  (void)test;
  (void)bench;
  (void)verdict;
  (void)lock_limit;
  return false;
}
