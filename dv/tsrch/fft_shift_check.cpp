// Shift model against wr_fft's own windows

#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "fft_shift_model.h"

namespace {

struct Window {
  int channel = 0;
  int log2_points = 0;
  int search_range = 0;
  bool combined = false;
  bool present = false;
  std::array<fftshift::LaneWindow, 2> lanes;
};

struct Output {
  int weighted = 0;
  std::array<int, 2> shift{};
  std::array<int, 2> exponent{};
  std::vector<std::array<int64_t, 4>> bins;
};

std::vector<std::string> fields_of(const std::string& line) {
  std::istringstream stream(line);
  std::vector<std::string> fields;
  std::string field;
  while (stream >> field) {
    fields.push_back(field);
  }
  return fields;
}

// Read the blocks of one dump: a header line with the tag, then its rows of four numbers
template <class Take>
bool read_blocks(const std::string& path, const char* tag, Take take) {
  std::ifstream file(path);
  if (!file) {
    std::printf("ERROR cannot read %s\n", path.c_str());
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    const std::vector<std::string> fields = fields_of(line);
    if (fields.empty()) {
      continue;
    }
    if (fields[0] != tag) {
      std::printf("ERROR %s: expected a %s header, got '%s'\n", path.c_str(), tag, line.c_str());
      return false;
    }
    if (!take(fields, file)) {
      std::printf("ERROR %s: a %s block ends early\n", path.c_str(), tag);
      return false;
    }
  }
  return true;
}

bool read_rows(std::istream& file, size_t count, std::vector<std::array<int64_t, 4>>& rows) {
  rows.resize(count);
  for (auto& row : rows) {
    if (!(file >> row[0] >> row[1] >> row[2] >> row[3])) {
      return false;
    }
  }
  std::string rest;
  std::getline(file, rest);
  return true;
}

int check_run(const std::string& run, int& windows_checked) {
  std::map<long, Window> windows;
  std::map<long, Output> outputs;
  const bool read_windows = read_blocks(run + "/fft_combined_windows.txt", "W",
      [&](const std::vector<std::string>& f, std::istream& file) {
        if (f.size() < 14) {
          return false;
        }
        Window& w = windows[std::stol(f[1])];
        w.channel = std::stoi(f[2]);
        w.log2_points = std::stoi(f[3]);
        w.lanes[0].scale_first = std::stoi(f[4]);
        w.lanes[0].scale_second = std::stoi(f[5]);
        w.lanes[1].scale_first = std::stoi(f[6]);
        w.lanes[1].scale_second = std::stoi(f[7]);
        w.search_range = std::stoi(f[8]);
        w.combined = std::stoi(f[11]) != 0;
        w.present = std::stoi(f[12]) != 0;
        std::vector<std::array<int64_t, 4>> rows;
        if (!read_rows(file, size_t(1) << w.log2_points, rows)) {
          return false;
        }
        for (const auto& row : rows) {
          w.lanes[0].samples.emplace_back(int(row[0]), int(row[1]));
          w.lanes[1].samples.emplace_back(int(row[2]), int(row[3]));
        }
        return true;
      });
  const bool read_outputs = read_blocks(run + "/fft_combined_outputs.txt", "R",
      [&](const std::vector<std::string>& f, std::istream& file) {
        if (f.size() < 14) {
          return false;
        }
        Output& o = outputs[std::stol(f[1])];
        o.weighted = std::stoi(f[8]);
        o.shift = {std::stoi(f[9]), std::stoi(f[10])};
        o.exponent = {std::stoi(f[11]), std::stoi(f[12])};
        return read_rows(file, size_t(std::stol(f[13])), o.bins);
      });
  if (!read_windows || !read_outputs) {
    return 1;
  }

  int failures = 0;
  int compared = 0;
  int from_kept = 0;
  std::map<int, fftshift::Result> previous;
  for (const auto& [ident, w] : windows) {
    const auto found = outputs.find(ident);
    if (found == outputs.end()) {
      continue;
    }
    const Output& o = found->second;
    const bool lane1_active = w.combined && w.present;

    // Bins and block exponent of every active lane
    for (int lane = 0; lane < (lane1_active ? 2 : 1); ++lane) {
      int exponent = 0;
      const auto bins = fftshift::lane_bins(w.lanes[size_t(lane)], exponent);
      int differ = 0;
      for (size_t k = 0; k < bins.size() && k < o.bins.size(); ++k) {
        differ += bins[k].real() != o.bins[k][2 * lane] || bins[k].imag() != o.bins[k][2 * lane + 1];
      }
      if (differ > 0 || bins.size() != o.bins.size() || exponent != o.exponent[size_t(lane)]) {
        std::printf("ERROR %s window %ld lane %d: %d bins differ, exponent %d against %d\n",
                    run.c_str(), ident, lane, differ, exponent, o.exponent[size_t(lane)]);
        ++failures;
      }
    }

    // Weighted lanes and shifts, the window's own or those of the channel's kept hit, which a
    // result of the next window carries when it passes that hit on
    const fftshift::Result model = fftshift::window_shifts(w.lanes, w.search_range, lane1_active);
    const auto before = previous.find(w.channel);
    const bool own = model.weighted == o.weighted && model.shift == o.shift;
    const bool kept = before != previous.end() && before->second.weighted == o.weighted &&
                      before->second.shift == o.shift;
    previous[w.channel] = model;
    from_kept += !own && kept;
    if (!own && !kept) {
      std::printf("ERROR %s window %ld: weighted %d shifts %d %d against %d, %d %d\n", run.c_str(),
                  ident, model.weighted, model.shift[0], model.shift[1], o.weighted, o.shift[0],
                  o.shift[1]);
      ++failures;
    }
    ++compared;
  }
  std::printf("%s: %d windows compared, %d with the kept hit's lane fields, %d mismatches\n",
              run.c_str(), compared, from_kept, failures);
  windows_checked += compared;
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  int failures = 0;
  int windows = 0;
  for (int arg = 1; arg < argc; ++arg) {
    failures += check_run(argv[arg], windows);
  }
  if (windows == 0) {
    std::printf("FAIL no window was compared\n");
    return 1;
  }
  std::printf("%s %d windows, %d mismatches\n", failures == 0 ? "PASS" : "FAIL", windows, failures);
  return failures == 0 ? 0 : 1;
}
