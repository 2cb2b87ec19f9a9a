#!/usr/bin/env python3
"""False-detection probability of the search threshold test on noise-only windows.

With white noise every bin power is exponential. The test compares the peak with the mean of
the C floor bins, which is Gamma distributed, so a bin crosses T times that mean with
probability (1 + T / C)^-C, and a window of M bins in range with about M times that.

A combined channel sums the two antennas' powers, each divided by its own floor, so a bin of
P is Gamma distributed with shape 2 and the floor with shape 2C. A bin then crosses T times
the floor with probability (1 + T / C)^-2C (1 + 2T / (1 + T / C)). With one antenna absent
the combined channel tests one lane against the same threshold.
"""

import math

RANGE_UNITS = 768          # +/-1.5 kHz in units of 4,000 / 2,048 Hz
TARGET = 1e-3              # false detections a window
THRESHOLDS = (18.0, 24.0)  # 8.8 values 4,608 and 6,144
COMBINED_THRESHOLDS = (8.0, 10.0, 12.0, 14.0, 16.0)


def bins_in_range(log2_points):
    return 2 * (RANGE_UNITS >> (11 - log2_points)) + 1


def false_rate(threshold, log2_points, lanes=1):
    bins = bins_in_range(log2_points)
    floor = bins - 3
    ratio = 1.0 + threshold / floor
    if lanes == 1:
        return bins * ratio ** (-floor)
    return bins * ratio ** (-2 * floor) * (1.0 + 2.0 * threshold / ratio)


def lowest_threshold(log2_points, lanes=1):
    low, high = 1.0, 64.0
    for _ in range(60):
        middle = (low + high) / 2
        if false_rate(middle, log2_points, lanes) > TARGET:
            low = middle
        else:
            high = middle
    return high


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


if __name__ == "__main__":
    main()
