// Shared pieces of the unit testbenches: the score, input files and port bit fields
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <type_traits>
#include <vector>

#include "verilated.h"

namespace unit {

// Groups passed and failed
struct Score {
  int passed = 0;
  int failed = 0;
};
inline Score score;

inline void report(const std::string& name, bool ok, const std::string& detail, int width = 26) {
  std::printf("%-*s %s  %s\n", width, name.c_str(), ok ? "PASS" : "FAIL", detail.c_str());
  if (ok) {
    ++score.passed;
  } else {
    ++score.failed;
  }
}

inline int summary(const char* unit) {
  std::printf("%s: %d passed, %d failed\n", unit, score.passed, score.failed);
  return score.failed == 0 ? 0 : 1;
}

inline std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

// Checks collected over a group and reported once, with the first failure
struct Group {
  int errors = 0;
  std::string first;
};
inline Group group;

inline void check(bool ok, const char* fmt, ...) {
  if (ok) return;
  char text[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  if (group.errors == 0) group.first = text;
  ++group.errors;
}

inline void begin_group() { group = Group{}; }

inline void end_group(const char* name) {
  if (group.errors == 0) {
    report(name, true, "");
  } else {
    report(name, false, format("%d errors, first: %s", group.errors, group.first.c_str()));
  }
}

// Input files written by the unit's generator. A missing file stops the run with exit code 2,
// so a test can never pass on absent stimulus.
template <typename T>
std::vector<T> load(const std::string& path) {
  std::ifstream file(path, std::ios::binary | std::ios::ate);
  if (!file) {
    std::fprintf(stderr, "missing %s\n", path.c_str());
    std::exit(2);
  }
  const std::streamsize size = file.tellg();
  file.seekg(0);
  std::vector<T> data(size / sizeof(T));
  file.read(reinterpret_cast<char*>(data.data()), size);
  return data;
}

inline std::map<std::string, long> load_params(const std::string& path) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "missing %s\n", path.c_str());
    std::exit(2);
  }
  std::map<std::string, long> params;
  std::string key;
  long value;
  while (file >> key >> value) params[key] = value;
  return params;
}

inline std::vector<std::string> read_lines(const std::string& path) {
  std::vector<std::string> lines;
  std::ifstream in(path);
  std::string line;
  while (std::getline(in, line)) {
    if (!line.empty()) lines.push_back(line);
  }
  return lines;
}

// Bit fields of a word array, bit 0 in the low bit of word 0
inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

inline int64_t sign_extend(int64_t value, int width) {
  const uint64_t field = uint64_t(value) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
  const uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((field ^ sign) - sign);
}

inline int64_t get_signed_bits(const uint32_t* words, int lsb, int width) {
  return sign_extend(static_cast<int64_t>(get_bits(words, lsb, width)), width);
}

inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

// Bit fields of a port of any width. Narrow ports are plain integers of 8 to 64 bits, so they
// are masked in place rather than written as 32-bit words.
template <typename T>
void put(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t ones = (width >= 64) ? ~0ull : ((1ull << width) - 1);
    const uint64_t mask = ones << lsb;
    port = static_cast<T>((uint64_t(port) & ~mask) | ((value << lsb) & mask));
  } else {
    set_bits(port.data(), lsb, width, value);
  }
}

template <typename T>
uint64_t get(const T& port, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t ones = (width >= 64) ? ~0ull : ((1ull << width) - 1);
    return (uint64_t(port) >> lsb) & ones;
  } else {
    return get_bits(port.data(), lsb, width);
  }
}

template <typename T>
int64_t get_signed(const T& port, int lsb, int width) {
  return sign_extend(static_cast<int64_t>(get(port, lsb, width)), width);
}

// Two-bit lane fields of a hex string, lane 0 in the lowest digit
inline std::vector<int> lanes_of_hex(const std::string& hex, int lanes) {
  std::vector<int> out(lanes, 0);
  for (int lane = 0; lane < lanes; ++lane) {
    const int digit = lane / 2;
    if (digit >= static_cast<int>(hex.size())) break;
    const char ch = hex[hex.size() - 1 - digit];
    const int value = (ch >= 'a') ? ch - 'a' + 10 : ch - '0';
    out[lane] = (value >> (2 * (lane % 2))) & 3;
  }
  return out;
}

}  // namespace unit
