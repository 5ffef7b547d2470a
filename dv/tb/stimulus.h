// ADC stimulus, transmitted payload and CD coefficients written by dv/py/channel.py
#pragma once

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "verilated.h"

// Byte packing into Verilator port types, byte 0 in bits [7:0]
inline void put_bytes(CData& port, const uint8_t* bytes, int count) {
  port = count > 0 ? bytes[0] : 0;
}

inline void put_bytes(SData& port, const uint8_t* bytes, int count) {
  port = 0;
  for (int i = 0; i < count; i++) port |= static_cast<SData>(bytes[i]) << (8 * i);
}

inline void put_bytes(IData& port, const uint8_t* bytes, int count) {
  port = 0;
  for (int i = 0; i < count; i++) port |= static_cast<IData>(bytes[i]) << (8 * i);
}

inline void put_bytes(QData& port, const uint8_t* bytes, int count) {
  port = 0;
  for (int i = 0; i < count; i++) port |= static_cast<QData>(bytes[i]) << (8 * i);
}

template <std::size_t Words>
void put_bytes(VlWide<Words>& port, const uint8_t* bytes, int count) {
  for (std::size_t w = 0; w < Words; w++) port[w] = 0;
  for (int i = 0; i < count; i++) port[i / 4] |= static_cast<EData>(bytes[i]) << (8 * (i % 4));
}

template <typename T>
void get_bytes(const T& port, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(static_cast<uint64_t>(port) >> (8 * i));
}

template <std::size_t Words>
void get_bytes(const VlWide<Words>& port, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(port[i / 4] >> (8 * (i % 4)));
}

inline std::map<std::string, double> read_key_values(const std::string& path) {
  std::map<std::string, double> values;
  std::ifstream in(path);
  std::string key;
  double value;
  while (in >> key >> value) values[key] = value;
  return values;
}

struct Stimulus {
  int ns = 0;
  int mode = 0;
  int bits_per_symbol = 2;
  int data_per_superframe = 0;
  int superframes = 0;
  size_t cycles = 0;
  std::vector<uint8_t> record;
  std::vector<uint8_t> payload;
  std::vector<int> coef_real;
  std::vector<int> coef_imag;

  bool load(const std::string& folder) {
    auto info = read_key_values(folder + "/stimulus.txt");
    if (info.empty()) {
      fprintf(stderr, "stimulus: cannot read %s/stimulus.txt\n", folder.c_str());
      return false;
    }
    ns = static_cast<int>(info["ns"]);
    mode = static_cast<int>(info["mode"]);
    bits_per_symbol = static_cast<int>(info["bits_per_symbol"]);
    data_per_superframe = static_cast<int>(info["data_per_superframe"]);
    superframes = static_cast<int>(info["superframes"]);
    cycles = static_cast<size_t>(info["cycles"]);
    if (!read_file(folder + "/stimulus.bin", record) || record.size() != cycles * row_bytes()) return false;
    if (!read_file(folder + "/payload.bin", payload)) return false;

    std::ifstream coef(folder + "/cd_coef.txt");
    int real, imag;
    while (coef >> real >> imag) {
      coef_real.push_back(real);
      coef_imag.push_back(imag);
    }
    return static_cast<int>(coef_real.size()) == 8 * ns;
  }

  size_t row_bytes() const { return 1 + 4 * static_cast<size_t>(ns); }
  bool valid(size_t cycle) const { return record[cycle * row_bytes()] != 0; }
  const uint8_t* lane(size_t cycle, int index) const { return &record[cycle * row_bytes() + 1 + index * ns]; }

  // Payload symbol of one polarization: bits b0.. in the low bits
  uint8_t payload_bits(int superframe, int data_index, int pol) const {
    return payload[(static_cast<size_t>(superframe) * data_per_superframe + data_index) * 2 + pol];
  }

  // Coefficient word of the window: imaginary in [27:14], real in [13:0]
  uint32_t coef_word(int index) const {
    return (static_cast<uint32_t>(coef_imag[index] & 0x3FFF) << 14) | static_cast<uint32_t>(coef_real[index] & 0x3FFF);
  }

 private:
  static bool read_file(const std::string& path, std::vector<uint8_t>& data) {
    std::ifstream in(path, std::ios::binary);
    if (!in) {
      fprintf(stderr, "stimulus: cannot read %s\n", path.c_str());
      return false;
    }
    data.assign(std::istreambuf_iterator<char>(in), std::istreambuf_iterator<char>());
    return true;
  }
};
