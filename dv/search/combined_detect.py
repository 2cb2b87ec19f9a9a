#!/usr/bin/env python3
"""Floating-point model of the combined search at 62.5 symbols/s.

Bursts of 128 symbols (64 of carrier, 32 alternating, then random) are sent on two antennas
with independent noise and phases, and searched with 2,048-point windows every 1,024 samples.
Each antenna's bin powers in range are divided by their mean, the two are added, and the peak
is compared with the mean of the floor bins. The model has no quantiser, block exponent or
holding of a spread peak, so it gives the statistic that the hardware approximates.
"""

import argparse

import numpy as np

TAP_RATE = 4000.0
POINTS = 2048
HOP = POINTS // 2
SYMBOL_RATE = 62.5
SAMPLES_PER_SYMBOL = int(TAP_RATE / SYMBOL_RATE)
RANGE_BINS = 768
THRESHOLDS = (8.0, 10.0, 12.0, 14.0, 16.0, 18.0, 20.0, 24.0)


def burst(rng, symbols=128):
    bits = np.zeros(symbols, dtype=int)
    bits[64:96] = np.arange(32) % 2 == 0
    bits[96:] = rng.integers(0, 2, symbols - 96)
    return np.repeat(1.0 - 2.0 * bits, SAMPLES_PER_SYMBOL)


def best_ratios(rng, esn0_db, lanes, b_level_db, b_burst, trials):
    bins = np.r_[np.arange(0, RANGE_BINS + 1), np.arange(POINTS - RANGE_BINS, POINTS)]
    ratios = np.zeros(trials)
    for trial in range(trials):
        lead = int(rng.uniform(POINTS, POINTS + HOP))
        shape = burst(rng)
        length = lead + len(shape) + POINTS
        carrier = rng.uniform(-1500.0, 1500.0)
        time = np.arange(length)
        streams = []
        for lane in range(lanes):
            sigma = 10.0 ** ((b_level_db if lane else 0.0) / 20.0)
            noise = sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
            amplitude = sigma * np.sqrt(10.0 ** (esn0_db / 10.0) * 2.0 * SYMBOL_RATE / TAP_RATE)
            signal = np.zeros(length, dtype=complex)
            if lane == 0 or b_burst:
                phase = rng.uniform(0.0, 2.0 * np.pi)
                signal[lead:lead + len(shape)] = amplitude * shape * np.exp(
                    1j * (2.0 * np.pi * carrier * time[lead:lead + len(shape)] / TAP_RATE + phase))
            streams.append(noise + signal)
        best = 0.0
        for end in range(POINTS, length + 1, HOP):
            if end <= lead:
                continue
            total = np.zeros(len(bins))
            for stream in streams:
                spectrum = np.abs(np.fft.fft(stream[end - POINTS:end])[bins]) ** 2
                total += spectrum / spectrum.mean()
            peak = int(np.argmax(total))
            floor = np.delete(total, [(peak - 1) % len(bins), peak, (peak + 1) % len(bins)])
            best = max(best, total[peak] / floor.mean())
        ratios[trial] = best
    return ratios


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)
    cases = [("A and B at 1.5 dB each", 1.5, 2, 0.0, True),
             ("A at 3 dB, B noise only at +13 dB", 3.0, 2, 13.0, False),
             ("A alone at 3 dB", 3.0, 1, 0.0, True)]
    print("case" + "".join(f"  T={t:4.1f}" for t in THRESHOLDS))
    for name, esn0_db, lanes, level, b_burst in cases:
        ratios = best_ratios(rng, esn0_db, lanes, level, b_burst, arguments.trials)
        print(name + "".join(f"  {np.mean(ratios > t):6.3f}" for t in THRESHOLDS))


if __name__ == "__main__":
    main()
