#!/usr/bin/env python3
"""False-detection probability of the search threshold test on noise-only windows.

With white noise every bin power is exponential. The test compares the peak with the mean of
the C floor bins, which is Gamma distributed, so a bin crosses T times that mean with
probability (1 + T / C)^-C, and a window of M bins in range with about M times that.

A combined channel sums the two antennas' powers, each divided by its own floor, so a bin of
P is Gamma distributed with shape 2 and the floor with shape 2C. A bin then crosses T times
the floor with probability (1 + T / C)^-2C (1 + 2T / (1 + T / C)). With one antenna absent
the combined channel tests one lane against the same threshold.

The aided test takes the peak of at most 2 A + 1 bins around the expected carrier, with
A = AID_RANGE >> (11 - log2 N), against the floor of the full range, so its rate is that of a
window of those few bins with the full range's floor count.
"""

import math

RANGE_UNITS = 768          # +/-1.5 kHz in units of 4,000 / 2,048 Hz
TARGET = 1e-3              # false detections a window
THRESHOLDS = (18.0, 24.0)  # 8.8 values 4,608 and 6,144
COMBINED_THRESHOLDS = (8.0, 10.0, 12.0, 14.0, 16.0)
AID_TARGET = 1e-4          # false detections a window of the aided test
AID_RANGES = (16, 32)      # AID_RANGE in units of 4,000 / 2,048 Hz
AID_THRESHOLDS = (9.0, 14.0)


def bins_in_range(log2_points):
    return 2 * (RANGE_UNITS >> (11 - log2_points)) + 1


def aided_bins(log2_points, aid_range):
    return 2 * (aid_range >> (11 - log2_points)) + 1


def false_rate(threshold, log2_points, lanes=1, bins=None):
    floor = bins_in_range(log2_points) - 3
    if bins is None:
        bins = bins_in_range(log2_points)
    ratio = 1.0 + threshold / floor
    if lanes == 1:
        return bins * ratio ** (-floor)
    return bins * ratio ** (-2 * floor) * (1.0 + 2.0 * threshold / ratio)


def lowest_threshold(log2_points, lanes=1, bins=None, target=TARGET):
    low, high = 1.0, 64.0
    for _ in range(60):
        middle = (low + high) / 2
        if false_rate(middle, log2_points, lanes, bins) > target:
            low = middle
        else:
            high = middle
    return high


def aided_table():
    print()
    print(f"aided test, lowest threshold for {AID_TARGET:.0e} and rates at " +
          ", ".join(f"{t:.1f}" for t in AID_THRESHOLDS))
    print("points  AID_RANGE  bins  lanes  lowest  " +
          "  ".join(f"rate at {t:4.1f}" for t in AID_THRESHOLDS))
    worst = {}
    for log2_points in range(11, 6, -1):
        for aid_range in AID_RANGES:
            bins = aided_bins(log2_points, aid_range)
            for lanes in (1, 2):
                lowest = lowest_threshold(log2_points, lanes, bins, AID_TARGET)
                rates = [false_rate(t, log2_points, lanes, bins) for t in AID_THRESHOLDS]
                for threshold, rate in zip(AID_THRESHOLDS, rates):
                    worst[(threshold, lanes)] = max(worst.get((threshold, lanes), 0.0), rate)
                print(f"{1 << log2_points:6d}  {aid_range:9d}  {bins:4d}  {lanes:5d}  "
                      f"{lowest:6.2f}  " + "  ".join(f"{rate:11.1e}" for rate in rates))
    for (threshold, lanes), rate in sorted(worst.items()):
        verdict = "meets" if rate <= AID_TARGET else "misses"
        print(f"aided threshold {threshold:4.1f} with {lanes} lane(s): worst {rate:.1e} a window, "
              f"{verdict} {AID_TARGET:.0e}")


def main():
    print(f"points  bins  lowest threshold for {TARGET:.0e}  " +
          "  ".join(f"rate at {t:4.1f}" for t in THRESHOLDS))
    for log2_points in range(11, 6, -1):
        lowest = lowest_threshold(log2_points)
        rates = "  ".join(f"{false_rate(t, log2_points):11.1e}" for t in THRESHOLDS)
        print(f"{1 << log2_points:6d}  {bins_in_range(log2_points):4d}  "
              f"{lowest:6.2f} ({math.ceil(lowest * 256):5d}/256)           {rates}")

    # Combined channels at 62.5 symbols/s, with both lanes weighted and with one
    log2_points = 11
    print()
    print(f"combined, {1 << log2_points} points: lowest threshold for {TARGET:.0e} "
          f"{lowest_threshold(log2_points, 2):.2f} with both lanes, "
          f"{lowest_threshold(log2_points, 1):.2f} with one")
    print("threshold  both lanes  one lane")
    for threshold in COMBINED_THRESHOLDS:
        print(f"{threshold:9.1f}  {false_rate(threshold, log2_points, 2):10.1e}  "
              f"{false_rate(threshold, log2_points, 1):8.1e}")

    aided_table()


if __name__ == "__main__":
    main()
