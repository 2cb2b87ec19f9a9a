// Test case files

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "wr_rng.h"

namespace wr {

// One line of a case: a directive, bare words and key=value pairs
struct Directive {
  std::string name;
  std::vector<std::string> words;
  std::map<std::string, std::string> keys;
  int line = 0;

  bool has(const std::string& key) const { return keys.count(key) != 0; }
  std::string text(const std::string& key, const std::string& fallback = "") const;

  // A number, or a uniform draw from a range written low..high
  double number(const std::string& key, double fallback, Rng& rng) const;
  double number(const std::string& key, double fallback) const;
  uint64_t integer(const std::string& key, uint64_t fallback) const;
  uint64_t integer(const std::string& key, uint64_t fallback, Rng& rng) const;

  // Channel lists such as 0-7,12,31 or all
  std::vector<int> channels(const std::string& key) const;
};

class CaseFile {
 public:
  bool load(const std::string& path, std::string& error);
  const std::vector<Directive>& directives() const { return directives_; }
  std::vector<const Directive*> all(const std::string& name) const;
  const Directive* first(const std::string& name) const;
  const std::string& path() const { return path_; }

 private:
  std::string path_;
  std::vector<Directive> directives_;
};

double parse_number(const std::string& text, Rng* rng);
std::vector<int> parse_channels(const std::string& text);

}  // namespace wr
