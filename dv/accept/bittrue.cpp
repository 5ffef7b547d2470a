// Bit-true model of the whole block on a run folder, compared beat by beat with the design
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "tg_model_top.h"
#include "run_folder.h"

using namespace tgm;

namespace {

struct Write {
  long cycle = 0;
  uint16_t address = 0;
  uint32_t data = 0;
  unsigned strobe = 0;
  bool error = false;
};

struct DesignBeat {
  long cycle = 0;
  bool tuser = false;
  bool tlast = false;
  std::vector<uint8_t> data;
};

bool read_file(const std::string& path, std::vector<uint8_t>& bytes) {
  std::ifstream file(path, std::ios::binary | std::ios::ate);
  if (!file) return false;
  const std::streamoff size = file.tellg();
  file.seekg(0);
  bytes.resize(static_cast<size_t>(size));
  file.read(reinterpret_cast<char*>(bytes.data()), size);
  return static_cast<bool>(file) || size == 0;
}

// Lanes in hex with lane 0 rightmost, as the design's dump writes them
Vector parse_lanes(const std::string& text, int lanes) {
  Vector v(lanes);
  for (int lane = 0; lane < lanes; ++lane) {
    const size_t end = text.size() - static_cast<size_t>(lane) * 6;
    v[lane] = unpack_sample(static_cast<uint32_t>(std::stoul(text.substr(end - 6, 6), nullptr, 16)));
  }
  return v;
}

std::string sample_text(const Sample& s) {
  char text[32];
  std::snprintf(text, sizeof(text), "(%d,%d)", s.i, s.q);
  return text;
}

// Vectors of one stage against the design's dump, matched by cycle: how many differ, and the
// first and last that do
std::string compare_stage(const std::vector<TopVector>& model, const std::map<long, PolVector>& design,
                          const char* stage) {
  long compared = 0, differ = 0, missing = 0, last = -1;
  std::string first;
  const long end = design.empty() ? 0 : design.rbegin()->first;
  for (const TopVector& expected : model) {
    if (expected.cycle > end) break;
    auto it = design.find(expected.cycle);
    if (it == design.end()) {
      ++missing;
      if (first.empty()) first = "cycle " + std::to_string(expected.cycle) + " has no vector in the design";
      continue;
    }
    ++compared;
    bool equal = true;
    for (int pol = 0; pol < 2 && equal; ++pol) {
      const Vector& e = pol ? expected.y : expected.x;
      const Vector& r = pol ? it->second.y : it->second.x;
      for (size_t lane = 0; lane < e.size() && lane < r.size(); ++lane) {
        if (e[lane] == r[lane]) continue;
        equal = false;
        if (first.empty())
          first = "cycle " + std::to_string(expected.cycle) + " " + (pol ? "Y" : "X") + " lane " +
                  std::to_string(lane) + " model " + sample_text(e[lane]) + " design " + sample_text(r[lane]);
        break;
      }
    }
    if (!equal) {
      ++differ;
      last = expected.cycle;
    }
  }
  std::string text = std::string(stage) + ": " + std::to_string(compared) + " vectors compared, " +
                     std::to_string(differ) + " differ, " + std::to_string(missing) + " missing in the design";
  if (!first.empty()) text += "; first at " + first + ", last differing cycle " + std::to_string(last);
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: bittrue RUN_FOLDER [+trace]\n");
    return 2;
  }
  const std::string folder = argv[1];
  bool trace = false;
  for (int a = 2; a < argc; ++a) {
    if (!std::strcmp(argv[a], "+trace")) trace = true;
  }

  auto summary = read_pairs(folder + "/stimulus.txt");
  if (!summary.count("ns")) {
    std::fprintf(stderr, "bittrue: no stimulus.txt in %s\n", folder.c_str());
    return 1;
  }
  const int ns = std::atoi(summary["ns"].c_str());
  const int nsym = ns / 2;
  std::vector<uint8_t> stimulus;
  if (!read_file(folder + "/stimulus.bin", stimulus)) {
    std::fprintf(stderr, "bittrue: no stimulus.bin in %s\n", folder.c_str());
    return 1;
  }
  const size_t row = 1 + 4 * static_cast<size_t>(ns);
  const long stimulus_cycles = static_cast<long>(stimulus.size() / row);

  // Resets and register writes that the testbench logged
  std::ifstream log(folder + "/writes.txt");
  if (!log) {
    std::fprintf(stderr, "bittrue: no writes.txt in %s\n", folder.c_str());
    return 1;
  }
  std::vector<Write> writes;
  std::vector<std::pair<long, int>> resets;
  std::vector<std::pair<long, int>> ready;
  long simulated = -1;
  std::string line;
  while (std::getline(log, line)) {
    std::istringstream words(line);
    std::string kind;
    words >> kind;
    if (kind == "reset") {
      long cycle;
      int level;
      words >> cycle >> level;
      resets.push_back({cycle, level});
    } else if (kind == "ready") {
      long cycle;
      int level;
      words >> cycle >> level;
      ready.push_back({cycle, level});
    } else if (kind == "end") {
      words >> simulated;
    } else if (kind == "write") {
      Write w;
      std::string address, data, strobe;
      int error;
      words >> w.cycle >> address >> data >> strobe >> error;
      w.address = static_cast<uint16_t>(std::stoul(address, nullptr, 16));
      w.data = static_cast<uint32_t>(std::stoul(data, nullptr, 16));
      w.strobe = static_cast<unsigned>(std::stoul(strobe, nullptr, 16));
      w.error = error != 0;
      writes.push_back(w);
    } else if (!kind.empty()) {
      std::fprintf(stderr, "bittrue: unreadable line in writes.txt: %s\n", line.c_str());
      return 1;
    }
  }

  if (resets.empty() || resets.front().first != 0) {
    std::fprintf(stderr, "bittrue: writes.txt does not give rst_n from the first cycle\n");
    return 1;
  }

  // Design beats
  std::vector<uint8_t> raw;
  if (!read_file(folder + "/beats.bin", raw)) {
    std::fprintf(stderr, "bittrue: no beats.bin in %s\n", folder.c_str());
    return 1;
  }
  const size_t data_bytes = static_cast<size_t>(nsym - 1) * 4;
  const size_t record = 8 + 1 + data_bytes;
  if (raw.size() % record) {
    std::fprintf(stderr, "bittrue: beats.bin is %zu bytes, not whole records of %zu\n", raw.size(), record);
    return 1;
  }
  std::vector<DesignBeat> design;
  for (size_t offset = 0; offset < raw.size(); offset += record) {
    DesignBeat b;
    uint64_t cycle;
    std::memcpy(&cycle, &raw[offset], 8);
    b.cycle = static_cast<long>(cycle);
    b.tuser = raw[offset + 8] & 1;
    b.tlast = (raw[offset + 8] >> 1) & 1;
    b.data.assign(raw.begin() + static_cast<long>(offset) + 9, raw.begin() + static_cast<long>(offset + record));
    design.push_back(b);
  }

  // The testbench stops a run at the event it measures, and the model stops with it
  if (simulated < 0) {
    std::fprintf(stderr, "bittrue: writes.txt has no end line, so the run did not finish\n");
    return 1;
  }
  const long end = simulated;

  // The internal vectors are kept only when the design's dump is there to compare them with
  TopModel model(ns);
  model.keep_trace = trace || static_cast<bool>(std::ifstream(folder + "/dump.txt"));
  size_t next_write = 0, next_ready = 0, next_reset = 0;
  bool tready = true, rst_n = false;
  long register_differences = 0;
  AdcVector adc;
  for (int lane = 0; lane < 4; ++lane) adc.lane[lane].assign(ns, 0);
  for (long cycle = 0; cycle < end; ++cycle) {
    bool valid = false;
    if (cycle < stimulus_cycles) {
      const uint8_t* bytes = &stimulus[static_cast<size_t>(cycle) * row];
      valid = bytes[0] != 0;
      for (int lane = 0; lane < 4; ++lane)
        for (int s = 0; s < ns; ++s) adc.lane[lane][s] = static_cast<int8_t>(bytes[1 + lane * ns + s]);
    }
    for (; next_ready < ready.size() && ready[next_ready].first <= cycle; ++next_ready)
      tready = ready[next_ready].second != 0;
    for (; next_reset < resets.size() && resets[next_reset].first <= cycle; ++next_reset)
      rst_n = resets[next_reset].second != 0;
    model.cycle(cycle, valid, adc, tready, rst_n);
    if (model.unsupported()) {
      std::fprintf(stderr, "bittrue: cycle %ld: %s\n", cycle, model.unsupported_reason().c_str());
      return 1;
    }

    for (; next_write < writes.size() && writes[next_write].cycle == cycle; ++next_write) {
      const Write& w = writes[next_write];
      bool accepted = model.write(w.address, w.data, w.strobe);
      if (w.address >= 0x1000 && accepted == w.error) ++register_differences;
    }
  }

  // Beat by beat, then symbol by symbol: the four LLRs of a symbol and its beat's tlast and tuser
  const std::vector<TopBeat>& expected = model.beats();
  long symbols = 0, mismatches = 0, first_cycle = -1, first_beat = -1;
  std::string first_text;
  const size_t beats = std::max(expected.size(), design.size());
  for (size_t k = 0; k < beats; ++k) {
    const bool have_model = k < expected.size();
    const bool have_design = k < design.size();
    for (int s = 0; s < nsym - 1; ++s) {
      for (int pol = 0; pol < 2; ++pol) {
        ++symbols;
        uint32_t model_llr = 0, design_llr = 0;
        if (have_model) model_llr = static_cast<uint32_t>(expected[k].beat.tdata.get(s * 32 + pol * 16, 16));
        if (have_design) design_llr = design[k].data[4 * s + 2 * pol] | (design[k].data[4 * s + 2 * pol + 1] << 8);
        bool differ = !have_model || !have_design || model_llr != design_llr ||
                      expected[k].beat.tlast != design[k].tlast || expected[k].tuser != design[k].tuser;
        if (!differ) continue;
        ++mismatches;
        if (first_cycle >= 0) continue;
        first_cycle = have_design ? design[k].cycle : expected[k].cycle;
        first_beat = static_cast<long>(k);
        char text[256];
        if (!have_model || !have_design) {
          std::snprintf(text, sizeof(text), "beat %zu only in the %s", k, have_model ? "model" : "design");
        } else {
          std::snprintf(text, sizeof(text),
                        "beat %zu symbol %d %s: model 0x%04x last %d user %d (cycle %ld), design 0x%04x last %d user %d",
                        k, s, pol ? "Y" : "X", model_llr, expected[k].beat.tlast, expected[k].tuser, expected[k].cycle,
                        design_llr, design[k].tlast, design[k].tuser);
        }
        first_text = text;
      }
    }
  }

  // Where the internal vectors part, from the design's dump when the run wrote one
  std::vector<std::string> stages;
  std::ifstream dump(folder + "/dump.txt");
  if (dump) {
    std::map<long, PolVector> design_vectors[3];
    const std::string names = "MFC";
    while (std::getline(dump, line)) {
      std::istringstream words(line);
      std::string stage, x, y;
      long cycle;
      if (!(words >> stage >> cycle >> x >> y)) continue;
      const size_t index = names.find(stage);
      if (index == std::string::npos) continue;
      design_vectors[index][cycle] = PolVector{parse_lanes(x, nsym), parse_lanes(y, nsym)};
    }
    const TopTrace& t = model.trace();
    stages.push_back(compare_stage(t.mimo, design_vectors[0], "tg_mimo"));
    stages.push_back(compare_stage(t.foe, design_vectors[1], "tg_foe"));
    stages.push_back(compare_stage(t.cpr, design_vectors[2], "tg_cpr"));
  }

  // The design's sequencer path, when the testbench printed it, against the model's
  std::string path_text;
  std::ifstream run_log(folder + "/run.log");
  while (run_log && std::getline(run_log, line)) {
    const std::string prefix = "link: states after cycle ";
    if (line.compare(0, prefix.size(), prefix)) continue;
    const long after = std::atol(line.c_str() + prefix.size());
    std::istringstream words(line.substr(line.find(':', prefix.size()) + 1));
    std::vector<std::pair<std::string, long>> visits;
    std::string word;
    while (words >> word) {
      const size_t at = word.find('@');
      if (at != std::string::npos) visits.push_back({word.substr(0, at), std::atol(word.c_str() + at + 1)});
    }
    std::vector<std::pair<std::string, long>> modelled;
    for (const auto& visit : model.trace().states)
      if (visit.first >= after) modelled.push_back({seq_state_name(visit.second), visit.first});

    // The testbench builds its path from polls and the event log, so it can miss a short state and
    // place an entry a few cycles off. Each of its visits must match a later model visit nearby.
    const long slack = 8;
    size_t next = 0, matched = 0;
    std::string parted;
    for (const auto& visit : visits) {
      size_t k = next;
      while (k < modelled.size() && modelled[k].second < visit.second - slack) ++k;
      while (k < modelled.size() && modelled[k].second <= visit.second + slack && modelled[k].first != visit.first) ++k;
      if (k < modelled.size() && modelled[k].first == visit.first && modelled[k].second <= visit.second + slack) {
        next = k + 1;
        ++matched;
        continue;
      }
      parted = "design " + visit.first + "@" + std::to_string(visit.second) + ", model " +
               (next < modelled.size() ? modelled[next].first + "@" + std::to_string(modelled[next].second) : "none");
      break;
    }
    if (parted.empty())
      path_text = "sequencer path follows the design's (" + std::to_string(matched) + " states after cycle " +
                  std::to_string(after) + ", within " + std::to_string(slack) + " cycles)";
    else
      path_text = "sequencer path parts after " + std::to_string(matched) + " states: " + parted;
  }

  FILE* out = std::fopen((folder + "/bittrue.txt").c_str(), "w");
  if (!out) {
    std::fprintf(stderr, "bittrue: cannot write bittrue.txt\n");
    return 1;
  }
  std::fprintf(out, "symbols %ld\nmismatches %ld\nfirst_cycle %ld\n", symbols, mismatches, first_cycle);
  std::fprintf(out, "model_beats %zu\ndesign_beats %zu\nfirst_beat %ld\n", expected.size(), design.size(), first_beat);
  if (!expected.empty()) std::fprintf(out, "model_first_beat_cycle %ld\n", expected.front().cycle);
  if (!design.empty()) std::fprintf(out, "design_first_beat_cycle %ld\n", design.front().cycle);
  std::fprintf(out, "register_differences %ld\n", register_differences);
  std::fclose(out);

  std::printf("bittrue: %ld symbols compared, %ld differ; model %zu beats, design %zu\n", symbols, mismatches,
              expected.size(), design.size());
  if (!first_text.empty()) std::printf("bittrue: first difference %s\n", first_text.c_str());
  for (const std::string& s : stages) std::printf("bittrue: %s\n", s.c_str());
  if (!path_text.empty()) std::printf("bittrue: %s\n", path_text.c_str());
  std::printf("bittrue: model states:");
  const auto& states = model.trace().states;
  for (size_t k = 0; k < states.size() && k < 40; ++k)
    std::printf(" %s@%ld", seq_state_name(states[k].second), states[k].first);
  std::printf("%s\n", states.size() > 40 ? " ..." : "");
  // The model's vectors in the format of the design's dump
  if (trace) {
    FILE* file = std::fopen((folder + "/model_dump.txt").c_str(), "w");
    const std::vector<TopVector>* stages_out[3] = {&model.trace().mimo, &model.trace().foe, &model.trace().cpr};
    for (int stage = 0; stage < 3 && file; ++stage) {
      for (const TopVector& v : *stages_out[stage]) {
        std::fprintf(file, "%c %ld ", "MFC"[stage], v.cycle);
        for (int pol = 0; pol < 2; ++pol) {
          const Vector& lanes = pol ? v.y : v.x;
          for (int lane = nsym - 1; lane >= 0; --lane) std::fprintf(file, "%06x", pack_sample(lanes[lane]));
          std::fprintf(file, pol ? "\n" : " ");
        }
      }
    }
    if (file) std::fclose(file);
  }
  return 0;
}
