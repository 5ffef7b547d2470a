// Shared pieces of the model checks: arguments, port packing, clocking and the score
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "verilated.h"
#include "tg_model.h"

namespace mcheck {

struct Args {
  int ns = 8;
  uint64_t seed = 1;
  long vectors = 0;
  int verbose = 0;
};

inline Args parse_args(int argc, char** argv) {
  Args args;
  for (int a = 1; a < argc; ++a) {
    const char* s = argv[a];
    if (!std::strncmp(s, "+ns=", 4)) args.ns = std::atoi(s + 4);
    else if (!std::strncmp(s, "+seed=", 6)) args.seed = std::strtoull(s + 6, nullptr, 0);
    else if (!std::strncmp(s, "+vectors=", 9)) args.vectors = std::atol(s + 9);
    else if (!std::strncmp(s, "+verbose=", 9)) args.verbose = std::atoi(s + 9);
  }
  return args;
}

// Port packing for narrow (integer) and wide (word array) ports
template <typename T>
void to_port(T& port, const tgm::Bits& bits) {
  if constexpr (std::is_integral_v<T>) {
    port = static_cast<T>(bits.get(0, static_cast<int>(sizeof(T) * 8)));
  } else {
    for (size_t w = 0; w < sizeof(T) / 4; ++w) port[w] = bits.word(w);
  }
}

template <typename T>
tgm::Bits from_port(const T& port, int width) {
  tgm::Bits bits(width);
  if constexpr (std::is_integral_v<T>) {
    bits.set(0, width, static_cast<uint64_t>(port));
  } else {
    for (size_t w = 0; w < bits.word_count(); ++w) bits.set_word(w, port[w]);
    if (width & 31) bits.set_word(bits.word_count() - 1, bits.word(bits.word_count() - 1) & ((1u << (width & 31)) - 1));
  }
  return bits;
}

template <typename T>
void put_vector(T& port, const tgm::Vector& v) { to_port(port, tgm::pack_vector(v)); }

template <typename T>
tgm::Vector get_vector(const T& port, int lanes) { return tgm::unpack_vector(from_port(port, lanes * 24), lanes); }

// Design under check with its clock and reset
template <typename Top>
class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    top_.reset(new Top(context_.get()));
  }
  ~Bench() { top_->final(); }

  Top& dut() { return *top_; }

  // Inputs are set before tick() and stay for one rising edge
  void tick() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void settle() { top_->eval(); }

  void reset(int cycles = 4) {
    top_->rst_n = 0;
    for (int c = 0; c < cycles; ++c) tick();
    top_->rst_n = 1;
  }

  uint64_t cycle() const { return cycle_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  uint64_t cycle_ = 0;
};

inline std::string hex_sample(const tgm::Sample& s) {
  char text[32];
  std::snprintf(text, sizeof(text), "(%d,%d)", s.i, s.q);
  return text;
}

// One line per check group, then the totals
class Score {
 public:
  explicit Score(const char* unit) : unit_(unit) {}

  void group(const std::string& name, long compared, long mismatches, const std::string& note = "") {
    bool ok = compared > 0 && mismatches == 0;
    std::printf("%s %-28s %s  compared %ld, mismatched %ld%s%s\n", ok ? "PASS" : "FAIL", name.c_str(),
                unit_, compared, mismatches, note.empty() ? "" : "  ", note.c_str());
    if (ok) ++passed_;
    else ++failed_;
  }

  int finish() {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    std::fflush(stdout);
    return failed_ ? 1 : 0;
  }

 private:
  const char* unit_;
  int passed_ = 0;
  int failed_ = 0;
};

// First few mismatch reports per group
class Reporter {
 public:
  explicit Reporter(int limit = 6) : limit_(limit) {}
  template <typename... A>
  void mismatch(const char* format, A... args) {
    ++count_;
    if (count_ <= limit_) {
      std::printf("  mismatch: ");
      std::printf(format, args...);
      std::printf("\n");
    }
  }
  long count() const { return count_; }
  void clear() { count_ = 0; }

 private:
  int limit_;
  long count_ = 0;
};

// Valid pattern with bubbles: about one cycle in `gap` idle, or none
class ValidPattern {
 public:
  ValidPattern(uint64_t seed, int gap) : rng_(seed), gap_(gap) {}
  bool next() { return gap_ <= 0 || (rng_() % gap_) != 0; }

 private:
  std::mt19937_64 rng_;
  int gap_;
};

}  // namespace mcheck
