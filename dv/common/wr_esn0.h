// Es/N0 field of a record

#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>

namespace wr {

constexpr double kEsn0ToleranceDb = 1.5;
constexpr double kEsn0LowestCheckedDb = 3.0;
constexpr double kEsn0StrongDb = 20.0;

// Unsigned 8.8 linear ratio in dB, and -99 dB for a field of 0
inline double esn0_field_db(uint32_t field) { return field ? 10.0 * std::log10(field / 256.0) : -99.0; }

// Largest value that the field holds, 24.08 dB
inline double esn0_full_scale_db() { return esn0_field_db(0xFFFF); }

// Value that the field must read within the tolerance. Above 20 dB the true
// value is limited to the full scale, because the field saturates there.
inline double esn0_expected_db(double true_db) {
  return true_db > kEsn0StrongDb ? std::min(true_db, esn0_full_scale_db()) : true_db;
}

// Whether a reading meets the tolerance, for a true value of 3 dB or more
inline bool esn0_within(double true_db, double reading_db) {
  return std::fabs(reading_db - esn0_expected_db(true_db)) <= kEsn0ToleranceDb;
}

}  // namespace wr
