#!/usr/bin/env python3
"""Timing search metrics for combined channels, in floating point"""

import argparse
import sys

import numpy as np

SAMPLES_PER_SYMBOL = 16
BLOCK_SAMPLES = 64
SETTLE = 16
LAST_SAMPLE = 1535
BLOCKS = (LAST_SAMPLE + 1 - SETTLE) // BLOCK_SAMPLES
FIRST_TEST_BLOCK = 2
CONTRAST = 21.0 / 16.0
CARRIER_SYMBOLS = 64
ALTERNATING_SYMBOLS = 32
SYNC_START = CARRIER_SYMBOLS + ALTERNATING_SYMBOLS
EARLY_SYMBOLS = 4
RATES = {62.5: 0.5, 1000.0: 8.0}
BIN_CYCLES = 4000.0 / 2048 / (SAMPLES_PER_SYMBOL * 62.5)

METRICS = ("single", "energy", "window", "window_eig", "window_eig_approx", "block", "block_eig",
           "hit_phase", "genie")


def magnitude_approx(c):
    """Magnitude as max(big, 7/8 big + 1/2 small) of the rails' absolute values"""
    a = np.abs(c.real)
    b = np.abs(c.imag)
    big = np.maximum(a, b)
    small = np.minimum(a, b)
    return np.maximum(big, big - big / 8 + small / 2)


def burst_symbols(rng, trials, count):
    """Carrier, alternating preamble, then random sync and data, as +1 and -1"""
    bits = np.zeros((trials, count), dtype=np.int8)
    bits[:, CARRIER_SYMBOLS:SYNC_START:2] = 1
    bits[:, SYNC_START:] = rng.integers(0, 2, size=(trials, count - SYNC_START))
    return 1.0 - 2.0 * bits


def lane_samples(rng, symbols, index, esn0_db, phase, cycles, live=True):
    """Tap samples of one antenna at unit noise power per sample"""
    trials, samples = index.shape
    noise = (rng.standard_normal((trials, samples)) +
             1j * rng.standard_normal((trials, samples))) / np.sqrt(2.0)
    if not live:
        return noise
    amplitude = np.sqrt(10.0 ** (esn0_db / 10.0) / SAMPLES_PER_SYMBOL)
    n = np.arange(samples)
    rotation = np.exp(2j * np.pi * (phase[:, None] + cycles[:, None] * n[None, :]))
    data = np.take_along_axis(symbols, index, axis=1)
    return amplitude * data * rotation + noise


def moving_sums(x):
    """16-sample sums y(n), with the history before the first sample taken as zero"""
    total = np.cumsum(x, axis=1)
    shifted = np.zeros_like(total)
    shifted[:, SAMPLES_PER_SYMBOL:] = total[:, :-SAMPLES_PER_SYMBOL]
    return total - shifted


def block_sums(values):
    """Per block and offset, the sum of the four samples of that offset"""
    trials = values.shape[0]
    used = values[:, SETTLE:SETTLE + BLOCKS * BLOCK_SAMPLES]
    shaped = used.reshape(trials, BLOCKS, 4, SAMPLES_PER_SYMBOL)
    return shaped.sum(axis=2)


def window_sums(blocks, length):
    """Sliding sums of the last `length` blocks, per block"""
    total = np.cumsum(blocks, axis=1)
    shifted = np.zeros_like(total)
    shifted[:, length:] = total[:, :-length]
    return total - shifted


def eigen(energy, difference, cross, approx=False):
    """Twice the larger eigenvalue of the lanes' 2 x 2 covariance"""
    if not approx:
        return energy + np.sqrt(difference ** 2 + 4.0 * np.abs(cross) ** 2)
    size = magnitude_approx(2.0 * cross)
    return energy + magnitude_approx(np.abs(difference) + 1j * size)


def search(blocks, lengths, combine=None):
    """First passing test per trial: returns its block (or -1) and the best offset.
    blocks is one array of block sums, or a tuple that combine turns into window totals."""
    first_array = blocks[0] if isinstance(blocks, tuple) else blocks
    trials = first_array.shape[0]
    totals = np.empty(first_array.shape)
    for length in (2, 4, 6, 8):
        chosen = lengths == length
        if not np.any(chosen):
            continue
        if combine is None:
            totals[chosen] = window_sums(blocks[chosen], length)
        else:
            totals[chosen] = combine(*[window_sums(b[chosen], length) for b in blocks])
    best = totals.max(axis=2)
    offset = totals.argmax(axis=2)
    passed = best * 16.0 > CONTRAST * totals.sum(axis=2)
    passed[:, :FIRST_TEST_BLOCK] = False
    first = np.where(passed.any(axis=1), passed.argmax(axis=1), -1)
    chosen_offset = offset[np.arange(trials), np.maximum(first, 0)]
    return first, chosen_offset


def run_point(rng, trials, rate, each_db, alone_db, dead=0.0):
    """Outcomes of every metric at one point"""
    apply = RATES[rate]
    start = rng.uniform(16.0, 64.0, trials) + apply
    lengths = 2 * (rng.integers(0, 4, trials) + 1)
    phase = rng.uniform(0.0, 1.0, trials)
    relative = rng.uniform(0.0, 1.0, trials)
    cycles = np.clip(0.25 * BIN_CYCLES * rng.standard_normal(trials), -BIN_CYCLES, BIN_CYCLES)
    samples = LAST_SAMPLE + 1
    n = np.arange(samples)
    position = start[:, None] + n[None, :] / SAMPLES_PER_SYMBOL
    index = np.floor(position).astype(np.int64)
    symbols = burst_symbols(rng, trials, int(index.max()) + 1)

    # Boundary: the last sample of a symbol, modulo 16
    change = index[:, 1:SAMPLES_PER_SYMBOL + 1] != index[:, :SAMPLES_PER_SYMBOL]
    truth = change.argmax(axis=1)

    lane0 = lane_samples(rng, symbols, index, each_db, phase, cycles)
    lane1 = lane_samples(rng, symbols, index, each_db, phase + relative, cycles, live=not dead)
    if dead:
        lane1 *= np.sqrt(dead)
    alone = lane_samples(rng, symbols, index, alone_db, phase, cycles)
    y0 = moving_sums(lane0)
    y1 = moving_sums(lane1)
    ya = moving_sums(alone)
    e0 = block_sums(np.abs(y0) ** 2)
    e1 = block_sums(np.abs(y1) ** 2)
    cross = block_sums(y0 * np.conj(y1))
    rotate = np.exp(-2j * np.pi * relative)[:, None]
    genie = block_sums(np.abs(y0 + rotate * y1) ** 2)

    # Relative phase from a detecting window of 32 carrier symbols, as a hit's peak bins give it
    carrier = SAMPLES_PER_SYMBOL * 32
    amplitude = np.sqrt(10.0 ** (each_db / 10.0) / SAMPLES_PER_SYMBOL)
    peak0 = amplitude * carrier * np.exp(2j * np.pi * phase) + np.sqrt(carrier / 2.0) * (
        rng.standard_normal(trials) + 1j * rng.standard_normal(trials))
    peak1 = (0.0 if dead else amplitude * carrier) * np.exp(2j * np.pi * (phase + relative)) + \
        np.sqrt((dead or 1.0) * carrier / 2.0) * (rng.standard_normal(trials) +
                                                 1j * rng.standard_normal(trials))
    hit = np.exp(-1j * np.angle(peak1 * np.conj(peak0)))[:, None]
    hit_phase = block_sums(np.abs(y0 + hit * y1) ** 2)

    energy = e0 + e1
    difference = e0 - e1
    results = {
        "single": search(block_sums(np.abs(ya) ** 2), lengths),
        "energy": search(energy, lengths),
        "window": search((energy, cross), lengths, lambda e, c: e + 2.0 * np.abs(c)),
        "window_eig": search((energy, difference, cross), lengths, eigen),
        "window_eig_approx": search((energy, difference, cross), lengths,
                                    lambda e, d, c: eigen(e, d, c, approx=True)),
        "block": search(energy + 2.0 * np.abs(cross), lengths),
        "block_eig": search(eigen(energy, difference, cross), lengths),
        "hit_phase": search(hit_phase, lengths),
        "genie": search(genie, lengths),
    }
    if dead:
        results["single"] = search(e0, lengths)
        results["genie"] = results["single"]

    outcome = {}
    for name, (first, offset) in results.items():
        test_sample = SETTLE + BLOCK_SAMPLES * first + BLOCK_SAMPLES - 1
        symbol = start + test_sample / SAMPLES_PER_SYMBOL
        error = np.abs(((offset - truth + 8) % SAMPLES_PER_SYMBOL) - 8)
        found = first >= 0
        in_time = found & (symbol <= SYNC_START - EARLY_SYMBOLS)
        early = found & (symbol < CARRIER_SYMBOLS + 1)
        good = in_time & (error <= 1)
        outcome[name] = (good.mean(), (in_time & ~good).mean(), (~in_time).mean(), early.mean())
    return outcome


def against_alone(rng, trials, live_db):
    """Share of searches equal to the live lane's alone, and share moved off a good boundary"""
    start = rng.uniform(16.0, 64.0, trials) + RATES[62.5]
    lengths = 2 * (rng.integers(0, 4, trials) + 1)
    phase = rng.uniform(0.0, 1.0, trials)
    noise = np.sqrt(rng.uniform(0.62, 1.25, trials))[:, None]
    n = np.arange(LAST_SAMPLE + 1)
    index = np.floor(start[:, None] + n[None, :] / SAMPLES_PER_SYMBOL).astype(np.int64)
    symbols = burst_symbols(rng, trials, int(index.max()) + 1)
    change = index[:, 1:SAMPLES_PER_SYMBOL + 1] != index[:, :SAMPLES_PER_SYMBOL]
    truth = change.argmax(axis=1)
    still = np.zeros(trials)
    y0 = moving_sums(lane_samples(rng, symbols, index, live_db, phase, still))
    y1 = moving_sums(noise * lane_samples(rng, symbols, index, live_db, phase, still, live=False))
    e0 = block_sums(np.abs(y0) ** 2)
    e1 = block_sums(np.abs(y1) ** 2)
    cross = block_sums(y0 * np.conj(y1))
    alone_first, alone_offset = search(e0, lengths)
    results = {
        "energy": search(e0 + e1, lengths),
        "window_eig_approx": search((e0 + e1, e0 - e1, cross), lengths,
                                    lambda e, d, c: eigen(e, d, c, approx=True)),
    }

    def error(offset):
        return np.abs(((offset - truth + 8) % SAMPLES_PER_SYMBOL) - 8)

    same = {}
    moved = {}
    for name, (first, offset) in results.items():
        same[name] = ((first == alone_first) & (offset == alone_offset)).mean()
        moved[name] = ((error(alone_offset) <= 1) & (error(offset) > 1)).mean()
    return same, moved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Compare combined metrics at 0 to 3 dB on each antenna with A alone 3 dB higher
    print("Es/N0 each  alone  rate    metric            good   wrong  late   early", flush=True)
    for rate in RATES:
        for each_db in (0.0, 1.0, 1.5, 2.0, 3.0):
            alone_db = each_db + 3.0
            outcome = run_point(rng, args.trials, rate, each_db, alone_db)
            for name in METRICS:
                good, wrong, late, early = outcome[name]
                print(f"{each_db:8.1f}  {alone_db:6.1f}  {rate:6.1f}  {name:16s} {good:6.3f} "
                      f"{wrong:6.3f} {late:6.3f} {early:6.3f}", flush=True)
        for alone_db in (3.5, 5.0):
            outcome = run_point(rng, args.trials, rate, 0.0, alone_db)
            good, wrong, late, early = outcome["single"]
            print(f"{'-':>8s}  {alone_db:6.1f}  {rate:6.1f}  {'single':14s} {good:6.3f} "
                  f"{wrong:6.3f} {late:6.3f} {early:6.3f}", flush=True)

    # Check that a dead lane with noise of half to twice the live lane's costs little
    print("dead lane: live Es/N0, dead noise, rate, metric, good, wrong, late, early", flush=True)
    for rate in RATES:
        for live_db in (3.0, 6.0, 9.0):
            for dead in (0.5, 2.0):
                outcome = run_point(rng, args.trials, rate, live_db, live_db, dead=dead)
                for name in ("single", "energy", "window", "window_eig", "window_eig_approx",
                             "hit_phase"):
                    good, wrong, late, early = outcome[name]
                    print(f"{live_db:8.1f}  {dead:6.1f}  {rate:6.1f}  {name:16s} {good:6.3f} "
                          f"{wrong:6.3f} {late:6.3f} {early:6.3f}", flush=True)

    # Compare with the live lane alone, as tsrch_lanes_dead_low does, with the dead lane's noise
    # spread over the range that its test measures
    print("dead lane against the live lane alone: live Es/N0, metric, same result, moved off the "
          "boundary", flush=True)
    for live_db in (6.0, 9.0, 12.0):
        same, moved = against_alone(rng, args.trials, live_db)
        for name in ("energy", "window_eig_approx"):
            print(f"{live_db:8.1f}  {name:18s} {same[name]:6.3f} {moved[name]:6.4f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
