#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <sstream>
#include <string>
#include <vector>

// A run stops after 20 failures
inline int failures = 0;

inline void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
inline void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::fprintf(stderr, "FAIL: ");
  std::vfprintf(stderr, format, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  if (++failures > 20) std::exit(1);
}

inline std::vector<std::string> split(const std::string& line) {
  std::istringstream stream(line);
  std::vector<std::string> words;
  std::string word;
  while (stream >> word) words.push_back(word);
  return words;
}

// LLRs of a case line, two hex digits each
inline void append_llrs(std::vector<int8_t>& llrs, const std::string& hex) {
  for (size_t i = 0; i + 1 < hex.size(); i += 2)
    llrs.push_back(static_cast<int8_t>(std::stoul(hex.substr(i, 2), nullptr, 16)));
}
