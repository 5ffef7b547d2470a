// Key and value pairs of a run folder's text files
#pragma once

#include <fstream>
#include <map>
#include <string>

inline std::map<std::string, std::string> read_pairs(const std::string& path) {
  std::map<std::string, std::string> pairs;
  std::ifstream in(path);
  std::string key, value;
  while (in >> key >> value) pairs[key] = value;
  return pairs;
}
