#!/usr/bin/env python3
"""Es/N0 floor of bursts through the DDC's halfbands.

Run from the repository root:  python3 dv/lane/esn0_floor.py [--bursts N] [--seed S] [--short]
"""

import argparse
import math
import os
import re

import numpy as np

SAMPLES_PER_SYMBOL = 16
SLIP_THRESHOLD = 256
EDGE_LOSS = 4.5
MOMENT_HOLDOFF = 48
LEARN_SHIFT = 6
DEAD_BAND = 4.0
PREAMBLE_CARRIER = 64
PREAMBLE_ALTERNATING = 32
TRACK_START = 80
LOOPS = (("integrating slip loop", True, None, 0.0), ("leak 2^-4", True, 4, 0.0),
         ("leak 2^-3", True, 3, 0.0), ("leak 2^-4, dead band 4", True, 4, DEAD_BAND),
         ("window at the transitions", False, None, 0.0))
SYNC_SYMBOLS = 32
SHORT_PAYLOAD = 8
SHORT_POINTS = (10.0, 12.0, 14.0, 16.0)
MOMENT_COUNT_MAX = 1023
NOISE_RMS = 600.0
SYMBOLS = 600
RATES = {1: "62.5 symbols/s", 5: "1,000 symbols/s"}

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def halfband_stages():
    """Lengths and terms of the DDC's halfbands, from the reference model's header."""
    with open(os.path.join(ROOT, "dv", "ddc", "ddc_tables.h"), encoding="utf-8") as handle:
        text = handle.read()
    lengths = [int(x) for x in re.search(r"kDdcLength\[kDdcStages\] = \{([^}]*)\}", text).group(1).split(",")]
    body = re.search(r"kDdcTerms\[kDdcStages\]\[\d+\] = \{(.*?)\};", text, re.S).group(1)
    terms = [[int(x) for x in row.split(",")] for row in re.findall(r"\{([^{}]*)\}", body)]
    return lengths, terms


def step_response(rate):
    """Cumulative step response of the cascade for a rate, its centre and its decimation."""
    lengths, terms = halfband_stages()
    stages = len(lengths) - min(rate, 5)
    response = np.array([1.0])
    for stage in range(stages):
        length = lengths[stage]
        taps = np.zeros(length)
        for k in range((length - 3) // 4 + 1):
            taps[2 * k] = taps[length - 1 - 2 * k] = terms[stage][k] / 65536.0
        taps[(length - 1) // 2] = 0.5
        spacing = 1 << stage
        spread = np.zeros(len(response) + (length - 1) * spacing)
        for k in range(length):
            spread[k * spacing:k * spacing + len(response)] += response * taps[k]
        response = spread
    return np.cumsum(response / response.sum()), (len(response) - 1) // 2, 1 << stages


class Burst:
    """Tap samples of one burst, as the lane's generator makes them."""

    def __init__(self, rate, esn0_db, rng, halfbands=True, preamble=False, bits=None):
        self.ppm = rng.uniform(-20.0, 20.0)
        self.phase = rng.uniform(0.0, 1.0)
        if bits is None:
            bits = rng.integers(0, 2, SYMBOLS)
        symbols = len(bits)
        if preamble:
            # Carrier, then alternating symbols, as the burst format starts
            bits[:PREAMBLE_CARRIER] = 0
            alternating = np.arange(PREAMBLE_ALTERNATING) % 2 == 0
            bits[PREAMBLE_CARRIER:PREAMBLE_CARRIER + PREAMBLE_ALTERNATING] = alternating
        levels = np.concatenate(([0.0], np.where(bits == 1, -1.0, 1.0), [0.0]))
        amplitude = math.sqrt(10.0 ** (esn0_db / 10.0) * 2.0 * NOISE_RMS ** 2 / SAMPLES_PER_SYMBOL)

        # Place every sample in its symbol
        count = int(symbols * SAMPLES_PER_SYMBOL / (1.0 + self.ppm * 1e-6)) - 2
        n = np.arange(count)
        symbol = np.floor((n + self.phase) * (1.0 + self.ppm * 1e-6) / SAMPLES_PER_SYMBOL).astype(int)
        own = levels[symbol + 1]
        if halfbands:
            # Share the sample with the neighbours through the step response
            cumulative, centre, decimation = step_response(rate)
            before = (self.start(symbol) - n) * decimation
            after = (self.start(symbol + 1) - n) * decimation
            next_share = self.below(cumulative, centre - np.ceil(after).astype(int))
            last_share = 1.0 - self.below(cumulative, centre - np.ceil(before).astype(int))
            own = own * (1.0 - next_share - last_share) + levels[symbol + 2] * next_share + \
                levels[symbol] * last_share
        self.samples = amplitude * own + NOISE_RMS * rng.standard_normal(count)

    def start(self, symbol):
        return symbol * SAMPLES_PER_SYMBOL / (1.0 + self.ppm * 1e-6) - self.phase

    @staticmethod
    def below(cumulative, index):
        return np.where(index < 0, 0.0, cumulative[np.clip(index, 0, len(cumulative) - 1)])


def track(burst, slip_loop=True, leak=None, dead_band=0.0):
    """Symbol values |Re P| x 256 / a, decisions and whole-sample window offsets.

    leak is the shift of the accumulator's leak at each transition, None for none, and
    dead_band is taken off the size of every timing error.
    """
    x = burst.samples
    position = int(math.ceil(burst.start(1)))
    accumulator = 0.0
    amplitude = None
    previous = None
    values, decisions, offsets = [], [], []
    for symbol in range(1, SYMBOLS - 2):
        # Slip one sample, or hold the window at the transitions
        if slip_loop:
            length = SAMPLES_PER_SYMBOL
            if accumulator >= SLIP_THRESHOLD:
                length, accumulator = SAMPLES_PER_SYMBOL + 1, 0.0
            elif accumulator <= -SLIP_THRESHOLD:
                length, accumulator = SAMPLES_PER_SYMBOL - 1, 0.0
        else:
            position = int(math.ceil(burst.start(symbol)))
            length = int(math.ceil(burst.start(symbol + 1))) - position
        end = position + length
        if end + 2 > len(x):
            break
        prompt = x[position:end].sum()
        if amplitude is None:
            amplitude = abs(prompt)
        decision = int(prompt < 0)

        # Add the timing error at a change of decision, from the boundary before the symbol
        if previous is not None and decision != previous:
            boundary = x[position - 2:position + 2].sum() * 256.0 / amplitude
            error = -boundary if previous else boundary
            error = math.copysign(max(abs(error) - dead_band, 0.0), error)
            if leak is not None:
                error -= math.floor(accumulator / 2 ** leak)
            accumulator += error

        values.append(abs(prompt) * 256.0 / amplitude)
        decisions.append(decision)
        offsets.append(end - math.ceil(burst.start(symbol + 1)))
        amplitude += (abs(prompt) - amplitude) / 16.0
        previous = decision
        position = end
    return np.array(values), np.array(decisions), np.array(offsets)


def transitions(decisions):
    lead = np.concatenate(([0], decisions[1:] != decisions[:-1])).astype(int)
    trail = np.concatenate((decisions[1:] != decisions[:-1], [0])).astype(int)
    return lead, trail


def moment_values(values, decisions):
    """Moment values with the edge term, from the moment holdoff on."""
    lead, trail = transitions(decisions)
    moment = values + EDGE_LOSS * (lead + trail)
    return moment[MOMENT_HOLDOFF:-1]


def learned_values(values, decisions, step=LEARN_SHIFT, start=0):
    """Moment values with each side's loss learned from the burst, from the moment holdoff on.

    Tracking starts at symbol start. Each side's loss starts at EDGE_LOSS as the moments start
    and follows the least-squares fit of |Re P| x 256 / a to 256 less the two losses, with the
    indicators centred so the mean does not enter.
    """
    lead, trail = transitions(decisions)
    losses = [EDGE_LOSS, EDGE_LOSS]
    moment = np.zeros(len(values))
    for n, value in enumerate(values):
        if n < start + MOMENT_HOLDOFF:
            continue
        sides = (lead[n], trail[n])
        moment[n] = value + losses[0] * sides[0] + losses[1] * sides[1]
        residual = value - 256.0 + sum(loss * (side - 0.5) for loss, side in zip(losses, sides))
        for k in range(2):
            losses[k] += (-residual if sides[k] else residual) * 2.0 ** -step
    return moment[start + MOMENT_HOLDOFF:-1]


def class_floor(moment, decisions):
    """Relative variance left once every class of transitions has its own mean."""
    lead, trail = transitions(decisions)
    classes = (2 * lead + trail)[MOMENT_HOLDOFF:-1]
    within = sum(moment[classes == c].var() * np.sum(classes == c) for c in range(4) if np.any(classes == c))
    return within / len(moment) / moment.mean() ** 2


def esn0_error_db(moment, esn0_db, scale=33.0 / 32.0):
    mean = moment.mean()
    return 10.0 * math.log10(mean * mean * scale / (2.0 * moment.var())) - esn0_db


def learned_error_db(moment, esn0_db):
    """Error with the 1/64 that undoes the noise of the learned losses."""
    return esn0_error_db(moment, esn0_db, 67.0 / 64.0)


def fixed_point_error_db(esn0_db, rng, trials=20000):
    """Error of the ratio's fixed-point arithmetic alone, readings below full scale."""
    reciprocal = [(2 * 2 ** 21 // (64 + j) + 1) // 2 for j in range(64)]
    errors = []
    for _ in range(trials):
        mean = rng.uniform(250.0, 262.0)
        ratio = 10.0 ** (esn0_db / 10.0) * rng.uniform(0.9, 1.0)
        variance = mean * mean * 33.0 / 32.0 / (2.0 * ratio)
        root = math.floor(mean * 256.0)
        second = math.floor((mean * mean + variance) * 4096.0)
        spread = (second << 4) - root * root
        exponent = spread.bit_length() - 1
        index = ((spread << 6) >> exponent) & 63
        field = ((root * root + (root * root >> 5)) * reciprocal[index]) >> (exponent + 8)
        if field < 0xFFFF:
            errors.append(10.0 * math.log10(field / 256.0) - 10.0 * math.log10(ratio))
    return np.array(errors)


def short_frame_bits(rng, payload=SHORT_PAYLOAD):
    """Preamble, sync word and the coded frame of a payload, as the lane's bursts carry them."""
    coded = 2 * (16 + 8 * payload + 32 + 6)
    alternating = (np.arange(PREAMBLE_ALTERNATING) % 2 == 0).astype(int)
    return np.concatenate((np.zeros(PREAMBLE_CARRIER, dtype=int), alternating,
                           rng.integers(0, 2, SYNC_SYMBOLS + coded)))


def track_from_timing(burst, symbols, timing_start, track_start, offset):
    """Symbol values and decisions from the start of TIMING to the end of the burst.

    In TIMING the window sits offset samples from the boundary and does not slip. At the start
    of TRACK it moves onto the boundary and the leaking slip loop with its dead band takes over.
    The amplitude average runs throughout, as in the tracker.
    """
    x = burst.samples
    position = int(math.ceil(burst.start(timing_start))) + offset
    accumulator = 0.0
    amplitude = None
    previous = None
    values, decisions = [], []
    for symbol in range(timing_start, symbols - 1):
        if symbol == track_start:
            position = int(math.ceil(burst.start(symbol)))
            accumulator = 0.0
        length = SAMPLES_PER_SYMBOL
        if symbol > track_start:
            if accumulator >= SLIP_THRESHOLD:
                length, accumulator = SAMPLES_PER_SYMBOL + 1, 0.0
            elif accumulator <= -SLIP_THRESHOLD:
                length, accumulator = SAMPLES_PER_SYMBOL - 1, 0.0
        end = position + length
        if end + 2 > len(x):
            break
        prompt = x[position:end].sum()
        if amplitude is None:
            amplitude = abs(prompt)
        decision = int(prompt < 0)

        # Step the slip loop at a change of decision
        if symbol > track_start and previous is not None and decision != previous:
            boundary = x[position - 2:position + 2].sum() * 256.0 / amplitude
            error = -boundary if previous else boundary
            error = math.copysign(max(abs(error) - DEAD_BAND, 0.0), error)
            error -= math.floor(accumulator / 16.0)
            accumulator += error

        values.append(abs(prompt) * 256.0 / amplitude)
        decisions.append(decision)
        amplitude += (abs(prompt) - amplitude) / 16.0
        previous = decision
        position = end
    return np.array(values), np.array(decisions)


def power_of_two_weight(count):
    """Weight of a new symbol as 2^-floor(log2(count + 1)), at least 1/1,024."""
    return 2.0 ** -min((count + 1).bit_length() - 1, 10)


def two_term_weight(count):
    """Weight of a new symbol as about 1 / (count + 1), from the two bits below the leading one."""
    n = min(count + 1, MOMENT_COUNT_MAX + 1)
    exponent = n.bit_length() - 1
    return 2.0 ** -exponent * (1.0, 0.75, 0.625, 0.5625)[((n << 2) >> exponent) & 3]


def short_frame_error_db(values, decisions, first, weight, learned, esn0_db):
    """Error of the estimate at the end of the frame, with the moments from symbol first on."""
    lead, trail = transitions(decisions)
    losses = [EDGE_LOSS, EDGE_LOSS]
    mean = square = None
    count = 0
    for n in range(first, len(values) - 1):
        sides = (lead[n], trail[n])
        if learned:
            value = values[n] + losses[0] * sides[0] + losses[1] * sides[1]
            residual = values[n] - 256.0 + sum(loss * (side - 0.5) for loss, side in zip(losses, sides))
            for k in range(2):
                losses[k] += (-residual if sides[k] else residual) * 2.0 ** -LEARN_SHIFT
        else:
            value = values[n] + EDGE_LOSS * (sides[0] + sides[1])
        if mean is None:
            mean, square, count = value, value * value, 1
            continue
        step = weight(count)
        mean += (value - mean) * step
        square += (value * value - square) * step
        count = min(count + 1, MOMENT_COUNT_MAX)
    scale = 67.0 / 64.0 if learned else 33.0 / 32.0
    return 10.0 * math.log10(mean * mean * scale / (2.0 * (square - mean * mean))) - esn0_db


def short_frames(bursts, rng, points=SHORT_POINTS):
    """Es/N0 error of 8-byte frames with the tracker's start, weights and transition losses."""
    estimators = (("2^-e weights, learned losses", power_of_two_weight, True),
                  ("2^-e weights, fixed losses", power_of_two_weight, False),
                  ("two-term weights, learned losses", two_term_weight, True),
                  ("two-term weights, fixed losses", two_term_weight, False))
    print(f"short frames: Es/N0 error of {SHORT_PAYLOAD}-byte frames, {bursts} bursts a point, "
          f"TIMING from symbol 16 to 64, TRACK 8 to 32 symbols later", flush=True)
    for rate, name in RATES.items():
        for esn0_db in points:
            errors = {label: [] for label, _, _ in estimators}
            lengths = []
            for _ in range(bursts):
                bits = short_frame_bits(rng)
                burst = Burst(rate, esn0_db, rng, bits=bits)
                timing_start = int(rng.integers(16, 65))
                track_start = timing_start + 8 * int(rng.integers(1, 5))
                offset = int(rng.integers(-7, 9))
                values, decisions = track_from_timing(burst, len(bits), timing_start, track_start, offset)
                first = track_start - timing_start + MOMENT_HOLDOFF
                lengths.append(len(values) - 1 - first)
                for label, weight, learned in estimators:
                    errors[label].append(short_frame_error_db(values, decisions, first, weight, learned, esn0_db))
            print(f"  {name} at {esn0_db:.0f} dB, {min(lengths)} to {max(lengths)} symbols in the moments:",
                  flush=True)
            for label, _, _ in estimators:
                error = np.array(errors[label])
                reach = abs(error.mean()) + 3.0 * error.std()
                print(f"    {label}: mean {error.mean():+.2f} dB, deviation {error.std():.2f} dB, "
                      f"|mean| + 3 deviations {reach:.2f} dB, highest {error.max():+.2f} dB, "
                      f"{int(np.sum(np.abs(error) > 1.5))} outside 1.5 dB", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--short", action="store_true", help="model short frames only")
    parser.add_argument("--points", type=float, nargs="+", default=list(SHORT_POINTS),
                        help="Es/N0 points of the short frames, dB")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failed = False
    if args.short:
        short_frames(args.bursts, rng, args.points)
        return 0

    # Measure the floor on nearly noiseless bursts
    print(f"floor: relative variance of the moment value at 60 dB, {args.bursts // 2} bursts of {SYMBOLS} symbols",
          flush=True)
    for rate, name in RATES.items():
        for label, slip_loop, leak, dead_band in LOOPS:
            floors, class_floors, learned_floors, off_grid = [], [], [], []
            for _ in range(max(1, args.bursts // 2)):
                values, decisions, offsets = track(Burst(rate, 60.0, rng), slip_loop, leak, dead_band)
                moment = moment_values(values, decisions)
                learned = learned_values(values, decisions)
                floors.append(moment.var() / moment.mean() ** 2)
                class_floors.append(class_floor(moment, decisions))
                learned_floors.append(learned.var() / learned.mean() ** 2)
                off_grid.append(np.mean(offsets[MOMENT_HOLDOFF:] != 0))
            floor = float(np.mean(floors))
            print(f"  {name}, {label}: floor {floor:.2e} ({256.0 * math.sqrt(floor):.1f} of 256 RMS, "
                  f"ceiling {10.0 * math.log10(1.0 / (2.0 * floor)):.1f} dB), "
                  f"{float(np.mean(learned_floors)):.2e} with each side's loss learned, "
                  f"{float(np.mean(class_floors)):.2e} with a mean for each side of transition, "
                  f"windows a whole sample off {100.0 * float(np.mean(off_grid)):.0f} %", flush=True)

    # Count the windows off the grid on noisy bursts
    print(f"timing: windows a whole sample off, {args.bursts} bursts of {SYMBOLS} symbols", flush=True)
    for rate, name in RATES.items():
        for esn0_db in (3.0, 7.8, 12.0):
            cells = []
            for label, slip_loop, leak, dead_band in LOOPS[:-1]:
                off_grid = []
                for _ in range(args.bursts):
                    _, _, offsets = track(Burst(rate, esn0_db, rng), slip_loop, leak, dead_band)
                    off_grid.append(np.mean(offsets[MOMENT_HOLDOFF:] != 0))
                cells.append(f"{label} {100.0 * float(np.mean(off_grid)):.1f} %")
            print(f"  {name} at {esn0_db:.1f} dB: " + ", ".join(cells), flush=True)

    # Compare the error of each loop and estimator, with and without the halfbands
    print(f"Es/N0 error: mean and standard deviation over {args.bursts} bursts of {SYMBOLS} symbols", flush=True)
    for rate, name in RATES.items():
        for esn0_db in (3.0, 12.0, 20.0, 22.0, 24.0):
            cells = []
            for halfbands in (True, False):
                for label, slip_loop, leak, dead_band in LOOPS:
                    if not halfbands and not slip_loop:
                        continue
                    fixed, learned = [], []
                    for _ in range(args.bursts):
                        values, decisions, _ = track(Burst(rate, esn0_db, rng, halfbands), slip_loop, leak, dead_band)
                        fixed.append(esn0_error_db(moment_values(values, decisions), esn0_db))
                        learned.append(learned_error_db(learned_values(values, decisions), esn0_db))
                    cells.append(f"{label}{'' if halfbands else ', no halfbands'}: "
                                 f"fixed {np.mean(fixed):+.2f} / {np.std(fixed):.2f} dB, "
                                 f"learned {np.mean(learned):+.2f} / {np.std(learned):.2f} dB")
            print(f"  {name} at {esn0_db:.0f} dB:", flush=True)
            for cell in cells:
                print(f"    {cell}", flush=True)

    # Follow the burst format, with tracking from the alternating symbols on
    print(f"with the preamble: Es/N0 error, tracking from symbol {TRACK_START}, "
          f"{args.bursts} bursts of {SYMBOLS} symbols", flush=True)
    for rate, name in RATES.items():
        for esn0_db in (20.0, 24.0):
            cells = []
            for label, slip_loop, leak, dead_band in LOOPS[:-1]:
                fixed, learned = [], []
                for _ in range(args.bursts):
                    values, decisions, _ = track(Burst(rate, esn0_db, rng, preamble=True), slip_loop, leak,
                                                 dead_band)
                    fixed.append(esn0_error_db(moment_values(values[TRACK_START:], decisions[TRACK_START:]),
                                               esn0_db))
                    learned.append(learned_error_db(learned_values(values, decisions, start=TRACK_START), esn0_db))
                cells.append(f"{label}: fixed {np.mean(fixed):+.2f} / {np.std(fixed):.2f} dB, "
                             f"learned {np.mean(learned):+.2f} / {np.std(learned):.2f} dB")
            print(f"  {name} at {esn0_db:.0f} dB:", flush=True)
            for cell in cells:
                print(f"    {cell}", flush=True)

    # Bound the ratio's own arithmetic
    print("fixed-point ratio: rounding of mu, m2 and the reciprocal table", flush=True)
    for esn0_db in (20.0, 22.0, 24.0):
        errors = fixed_point_error_db(esn0_db, rng)
        if len(errors) == 0:
            print(f"  {esn0_db:.0f} dB: no reading below full scale", flush=True)
            failed = True
            continue
        print(f"  {esn0_db:.0f} dB: mean {errors.mean():+.3f} dB, deviation {errors.std():.3f} dB, "
              f"worst {errors[np.argmax(np.abs(errors))]:+.3f} dB over {len(errors)} readings", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
