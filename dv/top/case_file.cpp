// Test case files

#include "case_file.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

namespace wr {

double parse_number(const std::string& text, Rng* rng) {
  const size_t dots = text.find("..");
  if (dots != std::string::npos) {
    const double low = std::stod(text.substr(0, dots), nullptr);
    const double high = std::stod(text.substr(dots + 2), nullptr);
    return rng ? rng->uniform(low, high) : 0.5 * (low + high);
  }
  if (text.size() > 2 && text[0] == '0' && (text[1] == 'x' || text[1] == 'X'))
    return static_cast<double>(std::stoull(text, nullptr, 16));
  return std::stod(text, nullptr);
}

std::vector<int> parse_channels(const std::string& text) {
  std::vector<int> channels;
  if (text == "all") {
    for (int channel = 0; channel < 32; ++channel) channels.push_back(channel);
    return channels;
  }
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (item.empty()) continue;
    const size_t dash = item.find('-');
    if (dash == std::string::npos) {
      channels.push_back(std::stoi(item));
    } else {
      const int low = std::stoi(item.substr(0, dash));
      const int high = std::stoi(item.substr(dash + 1));
      for (int channel = low; channel <= high; ++channel) channels.push_back(channel);
    }
  }
  for (int channel : channels)
    if (channel < 0 || channel > 31) throw std::invalid_argument("channel out of range: " + text);
  return channels;
}

std::string Directive::text(const std::string& key, const std::string& fallback) const {
  auto it = keys.find(key);
  return it == keys.end() ? fallback : it->second;
}

double Directive::number(const std::string& key, double fallback, Rng& rng) const {
  auto it = keys.find(key);
  return it == keys.end() ? fallback : parse_number(it->second, &rng);
}

double Directive::number(const std::string& key, double fallback) const {
  auto it = keys.find(key);
  return it == keys.end() ? fallback : parse_number(it->second, nullptr);
}

uint64_t Directive::integer(const std::string& key, uint64_t fallback) const {
  auto it = keys.find(key);
  return it == keys.end() ? fallback : std::stoull(it->second, nullptr, 0);
}

uint64_t Directive::integer(const std::string& key, uint64_t fallback, Rng& rng) const {
  auto it = keys.find(key);
  if (it == keys.end()) return fallback;
  const size_t dots = it->second.find("..");
  if (dots == std::string::npos) return std::stoull(it->second, nullptr, 0);
  const uint64_t low = std::stoull(it->second.substr(0, dots), nullptr, 0);
  const uint64_t high = std::stoull(it->second.substr(dots + 2), nullptr, 0);
  if (high < low) throw std::invalid_argument("empty range " + it->second);
  return static_cast<uint64_t>(rng.range(static_cast<int64_t>(low), static_cast<int64_t>(high)));
}

std::vector<int> Directive::channels(const std::string& key) const {
  auto it = keys.find(key);
  if (it != keys.end()) return parse_channels(it->second);
  return words.empty() ? std::vector<int>{} : parse_channels(words.front());
}

bool CaseFile::load(const std::string& path, std::string& error) {
  path_ = path;
  std::ifstream file(path);
  if (!file) {
    error = "cannot open case file " + path;
    return false;
  }
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::stringstream stream(line);
    Directive directive;
    directive.line = number;
    if (!(stream >> directive.name)) continue;
    std::string word;
    while (stream >> word) {
      const size_t equals = word.find('=');
      if (equals == std::string::npos) {
        directive.words.push_back(word);
      } else {
        directive.keys[word.substr(0, equals)] = word.substr(equals + 1);
      }
    }
    directives_.push_back(directive);
  }
  return true;
}

std::vector<const Directive*> CaseFile::all(const std::string& name) const {
  std::vector<const Directive*> found;
  for (const Directive& directive : directives_)
    if (directive.name == name) found.push_back(&directive);
  return found;
}

const Directive* CaseFile::first(const std::string& name) const {
  for (const Directive& directive : directives_)
    if (directive.name == name) return &directive;
  return nullptr;
}

}  // namespace wr
