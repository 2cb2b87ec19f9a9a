#!/usr/bin/env python3
"""Check the ingress outputs, drops, power meter and AGC against a bit-exact model.

Usage: check_ingress.py RUN_DIR [--band-edges | --settle]

With --band-edges the run must hold windows of 16 blocks whose mean power lies exactly on each edge
of the dead band, where the gain holds.

With --settle the run is the AGC's settling case: blocks.txt holds every power block of each trial,
the gain after each block must follow the AGC rule applied to the power seen, and after the walk
back the median of five blocks must come inside the dead band, and stay there for 24 blocks with
the gain held, within the settling limit. attack.txt holds the attack trials, whose gain must also
follow the rule, and whose power must come back within the fast band within ceil(N / 8) blocks when
it rises to N dB above the target, one more where the first blocks of the rise saturate.
"""

import math
import os
import sys
from collections import deque

FRAME_SAMPLES = 16
FIFO_DEPTH = 8
GAIN_STEPS = 128
GAIN_RESET = 48
PUSH_DELAY = 6
LEVEL_DELAY = 11
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
SETTLED_SAMPLES = 1000
SETTLED_BLOCKS = 16
SETTLED_LIMIT_DB = 0.5
DC_PHASE_SAMPLES = 800
DC_PRESENT = 100.0
DC_RESIDUE_LIMIT = 40.0
BAND_DB = 0.37
MEDIAN_BLOCKS = 5
SETTLE_LIMIT_BLOCKS = 96
HOLD_BLOCKS = 24


def gain_entry(step):
    """Mantissa and shift of 10^(step / 40): m x 2^(shift - 15), m in [2^15, 2^16)."""
    gain = 10.0 ** (step / 40.0)
    shift = math.floor(math.log2(gain))
    mantissa = math.floor(gain * 2.0 ** (15 - shift) + 0.5)
    if mantissa >= 1 << 16:
        shift += 1
        mantissa = math.floor(gain * 2.0 ** (15 - shift) + 0.5)
    return mantissa, shift


GAIN_TABLE = [gain_entry(step) for step in range(GAIN_STEPS)]


WINDOW_BLOCKS = 16
ATTACK_MIN = 2
ATTACK_MAX = 16
ATTACK_SHIFT = 9


def attack_ratio(steps):
    """Power k / 2 dB above the target in units of 1 / 128 (C_k of the attack rule)."""
    return round(128 * 10.0 ** (steps / 20.0))


ATTACK_RATIOS = {steps: attack_ratio(steps) for steps in range(ATTACK_MIN, ATTACK_MAX + 1)}


def attack_steps(power, target):
    """Steps down for a block above the fast band: the largest k with POWER >= 512 x C_k x T."""
    return max(steps for steps, ratio in ATTACK_RATIOS.items()
               if steps == ATTACK_MIN or power >> ATTACK_SHIFT >= ratio * target)


def thresholds(target):
    """Dead band (about +/-0.37 dB) and fast band (about +/-1 dB) of the AGC around target x 2^16."""
    scaled = target << 16
    high = scaled + (scaled >> 4) + (scaled >> 5) - (scaled >> 8)
    low = scaled - (scaled >> 4) - (scaled >> 6) - (scaled >> 8)
    fast_high = scaled + (scaled >> 2) + (scaled >> 7)
    fast_low = scaled - (scaled >> 3) - (scaled >> 4) - (scaled >> 6)
    return high, low, fast_high, fast_low


class Agc:
    """A step at once beyond the fast band, the whole excess above it, inside it on the mean of
    each window of 16 blocks."""

    def __init__(self):
        self.window = []
        self.edges = {"upper": 0, "lower": 0}

    def block(self, power, step, target, freeze):
        """The gain step after a block of this power."""
        high, low, fast_high, fast_low = thresholds(target)
        self.window.append(power)
        full = len(self.window) == WINDOW_BLOCKS
        total = sum(self.window)
        if freeze or power > fast_high or power < fast_low or full:
            self.window = []
        if freeze:
            return step
        if power > fast_high:
            return max(step - attack_steps(power, target), 0)
        if power < fast_low:
            return min(step + 1, GAIN_STEPS - 1)
        if full and total in (WINDOW_BLOCKS * high, WINDOW_BLOCKS * low):
            self.edges["upper" if total == WINDOW_BLOCKS * high else "lower"] += 1
        if full and total > WINDOW_BLOCKS * high:
            return max(step - 1, 0)
        if full and total < WINDOW_BLOCKS * low:
            return min(step + 1, GAIN_STEPS - 1)
        return step


class Model:
    """The ingress datapath, one accepted sample at a time."""

    def __init__(self):
        self.estimate = [0, 0]
        self.step = GAIN_RESET
        self.power = 0
        self.sum = 0
        self.count = 0
        self.history = []
        self.agc = Agc()
        self.edges = self.agc.edges

    def remove_dc(self, rail, sample, shift):
        if shift == 0:
            error = sample << 16
            self.estimate[rail] = 0
        else:
            error = (sample << 16) - self.estimate[rail]
            self.estimate[rail] += error >> shift
        return error >> 12

    def apply_gain(self, level):
        mantissa, shift = GAIN_TABLE[self.step]
        down = 19 - shift
        value = (level * mantissa + (1 << (down - 1))) >> down
        return max(SAMPLE_MIN, min(SAMPLE_MAX, value))

    def process(self, i, q, dc_shift, power_log2, target, freeze):
        out_i = self.apply_gain(self.remove_dc(0, i, dc_shift))
        out_q = self.apply_gain(self.remove_dc(1, q, dc_shift))
        energy = out_i * out_i + out_q * out_q
        mask = (1 << power_log2) - 1
        block_end = (self.count & mask) == mask
        if block_end:
            total = self.sum + energy
            self.sum = 0
            self.count = 0
            self.power = total >> power_log2
            self.history.append(self.power)
            self.step = self.agc.block(self.power, self.step, target, freeze)
        else:
            self.sum += energy
            self.count += 1
        return out_i, out_q, block_end


def read_rows(path):
    rows = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if line.strip():
                rows.append([int(word) for word in line.split()])
    return rows


class Checker:
    def __init__(self):
        self.failures = 0
        self.reported = 0

    def fail(self, message):
        self.failures += 1
        if self.reported < 20:
            print(f"  FAILED: {message}")
            self.reported += 1

    def expect(self, condition, message):
        if condition:
            print(f"  ok: {message}")
        else:
            self.fail(message)


def check_segment(check, segment, inputs, outputs, drops, reset_cycle, edges):
    model = Model()
    expected = []
    previous_cycle = None
    level_checks = 0
    steps = []
    phase_start = 0
    phase_key = None
    referred = []
    for index, row in enumerate(inputs):
        (_, cycle, i, q, dc_shift, power_log2, target, freeze, timebase, power_seen,
         gain_seen) = row
        key = (dc_shift, power_log2, target, freeze)
        if key != phase_key:
            check_settled(check, segment, inputs, phase_start, index, model)
            check_dc(check, segment, inputs, phase_start, index, referred)
            phase_key = key
            phase_start = index
            model.history = []
        # Levels seen at acceptance reflect every block that ended long enough before
        if previous_cycle is None or cycle - previous_cycle >= LEVEL_DELAY:
            level_checks += 1
            if (power_seen, gain_seen) != (model.power, model.step):
                check.fail(f"segment {segment} sample {index}: power {power_seen} gain "
                           f"{gain_seen}, model {model.power} {model.step}")
        before = model.step
        out_i, out_q, block_end = model.process(i, q, dc_shift, power_log2, target, freeze)
        gain = 10.0 ** (before / 40.0)
        referred.append((out_i / gain, out_q / gain))
        if block_end:
            steps.append(model.step - before)
        frame_end = index % FRAME_SAMPLES == FRAME_SAMPLES - 1
        expected.append((cycle, out_i, out_q, frame_end, timebase, before))
        previous_cycle = cycle
    check_settled(check, segment, inputs, phase_start, len(inputs), model)
    check_dc(check, segment, inputs, phase_start, len(inputs), referred)
    for edge, count in model.edges.items():
        edges[edge] += count

    # Queue model: push PUSH_DELAY cycles after acceptance, pops as observed
    pops = {row[1]: row for row in outputs}
    pushes = {entry[0] + PUSH_DELAY: entry for entry in expected
              if entry[0] + PUSH_DELAY < reset_cycle}
    lost = len(expected) - len(pushes)
    queue = deque()
    predicted_drops = []
    popped = 0
    edges = sorted(set(pushes) | set(pops))
    for edge in edges:
        occupancy = len(queue)
        if edge in pops:
            if occupancy == 0:
                check.fail(f"segment {segment}: output at cycle {edge} from an empty queue")
                continue
        if edge in pushes:
            if occupancy < FIFO_DEPTH:
                queue.append(pushes[edge])
            else:
                predicted_drops.append(edge + 1)
        if edge in pops:
            entry = queue.popleft()
            popped += 1
            _, cycle, out_i, out_q, frame_end, stamp, gain = pops[edge]
            want = (entry[1], entry[2], 1 if entry[3] else 0)
            if (out_i, out_q, frame_end) != want:
                check.fail(f"segment {segment} output at cycle {cycle}: "
                           f"({out_i}, {out_q}, end {frame_end}), model {want}")
            if entry[3] and stamp != entry[4]:
                check.fail(f"segment {segment} frame end at cycle {cycle}: stamp {stamp}, "
                           f"model {entry[4]}")
            if gain != entry[5]:
                check.fail(f"segment {segment} output at cycle {cycle}: gain {gain}, "
                           f"model {entry[5]}")
    observed_drops = [row[1] for row in drops]
    if observed_drops != predicted_drops:
        check.fail(f"segment {segment}: overflow pulses at {observed_drops[:8]}, "
                   f"model {predicted_drops[:8]}")
    rise = max((step for step in steps), default=0)
    fall = max((-step for step in steps), default=0)
    frame_ends = sum(1 for entry in expected if entry[3])
    print(f"segment {segment}: {len(inputs)} in, {popped} out, {len(observed_drops)} dropped, "
          f"{len(queue)} left, {lost} lost to reset, {frame_ends} frame ends, {len(steps)} blocks, "
          f"{level_checks} level checks, largest steps {rise} up and {fall} down")
    if rise > 1 or fall > ATTACK_MAX:
        check.fail(f"segment {segment}: a block moved the gain by {rise} steps up or {fall} down")
    return popped + len(queue) + len(observed_drops) + lost == len(inputs)


def check_dc(check, segment, inputs, start, end, referred):
    """Over the last quarter of a long phase the output keeps or loses the input's DC."""
    if end - start < DC_PHASE_SAMPLES:
        return
    tail = slice(end - (end - start) // 4, end)
    dc_shift = inputs[start][4]
    for rail, name in ((0, "I"), (1, "Q")):
        dc_in = sum(row[2 + rail] for row in inputs[tail]) / len(inputs[tail])
        dc_out = sum(row[rail] for row in referred[tail]) / len(referred[tail])
        if abs(dc_in) < DC_PRESENT:
            continue
        if dc_shift:
            check.expect(abs(dc_out) <= DC_RESIDUE_LIMIT,
                         f"segment {segment}, samples {start} to {end}: DC shift {dc_shift} takes "
                         f"{name} from {dc_in:+.1f} to {dc_out:+.1f} ADC steps")
        else:
            check.expect(abs(dc_out - dc_in) <= DC_RESIDUE_LIMIT,
                         f"segment {segment}, samples {start} to {end}: remover off keeps "
                         f"{name} at {dc_out:+.1f} of {dc_in:+.1f} ADC steps")


def check_settled(check, segment, inputs, start, end, model):
    """After a long phase with the AGC free, the mean power of the last blocks is on target."""
    if end - start < SETTLED_SAMPLES or len(model.history) < SETTLED_BLOCKS:
        return
    freeze = inputs[start][7]
    target = inputs[start][6]
    if freeze or model.step in (0, GAIN_STEPS - 1):
        return
    mean = sum(model.history[-SETTLED_BLOCKS:]) / SETTLED_BLOCKS
    level_db = 10 * math.log10(max(mean, 1) / (target << 16))
    check.expect(abs(level_db) <= SETTLED_LIMIT_DB,
                 f"segment {segment}, samples {start} to {end}: mean power of the last "
                 f"{SETTLED_BLOCKS} blocks {level_db:+.2f} dB from target {target}, "
                 f"gain step {model.step}")


def check_settle(check, run_dir):
    """Replay the AGC on each trial's block powers and measure the settling after the walk back."""
    trials = {}
    with open(os.path.join(run_dir, "blocks.txt"), encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            trial, side, kind, phase, block, power, gain, target = words
            trials.setdefault(int(trial), []).append(
                (int(side), kind, phase, int(block), int(power), int(gain), int(target)))
    check.expect(len(trials) > 0, f"{len(trials)} trials in blocks.txt")
    times = []
    spread = []
    spread_dof = 0
    for trial, rows in sorted(trials.items()):
        agc = Agc()
        step = GAIN_RESET
        mismatches = 0
        for _, _, _, block, power, gain, target in rows:
            step = agc.block(power, step, target, False)
            if gain != step and mismatches == 0:
                check.fail(f"trial {trial} block {block}: gain {gain} after power {power}, "
                           f"model {step}")
                mismatches += 1
            step = gain
        side, kind = rows[0][0], rows[0][1]
        back = [row[2:] for row in rows if row[2] == "back"]
        # The gain logged with a block applies from the next block on. After a fade the attack
        # can take the gain one step past the reset gain.
        arrival = next((index + 1 for index, row in enumerate(back)
                        if (row[3] >= GAIN_RESET if side < 0 else row[3] <= GAIN_RESET)), None)
        if arrival is None or arrival + MEDIAN_BLOCKS > len(back):
            check.fail(f"trial {trial}: the walk back never reached gain {GAIN_RESET}")
            continue
        arrival_gain = back[arrival - 1][3]
        levels = [10 * math.log10(max(row[2], 1) / (row[4] << 16)) for row in back]
        medians = [None] * len(back)
        for index in range(MEDIAN_BLOCKS - 1, len(back)):
            medians[index] = sorted(levels[index - MEDIAN_BLOCKS + 1:index + 1])[MEDIAN_BLOCKS // 2]
        first_levels = levels[arrival:arrival + MEDIAN_BLOCKS]
        edge = sum(first_levels) / MEDIAN_BLOCKS
        if kind == "noise":
            spread.extend(level - edge for level in first_levels)
            spread_dof += MEDIAN_BLOCKS - 1

        # Settled from the first block after which the median stays inside and the gain holds
        settled = None
        for index in range(arrival, len(back) - HOLD_BLOCKS):
            run = range(index, index + HOLD_BLOCKS + 1)
            if all(medians[at] is not None and abs(medians[at]) <= BAND_DB
                   and back[at][3] == back[index - 1][3] for at in run):
                settled = index
                break
        if settled is None:
            check.fail(f"trial {trial}: first five blocks at {edge:+.2f} dB, median of "
                       f"{MEDIAN_BLOCKS} blocks not settled inside +/-{BAND_DB} dB in "
                       f"{len(back) - arrival} blocks after the walk back, gain {back[-1][3]}")
            if kind == "noise":
                times.append(math.inf)
            continue
        blocks = settled - arrival + 1
        if kind == "tone":
            # A steady power outside the band steps at the end of the first window
            first = next((index for index in range(arrival, len(back))
                          if back[index][3] != arrival_gain), len(back))
            check.expect(first - arrival + 1 <= WINDOW_BLOCKS,
                         f"trial {trial}: tone at {edge:+.2f} dB stepped after "
                         f"{first - arrival + 1} blocks (limit {WINDOW_BLOCKS}), median inside "
                         f"+/-{BAND_DB} dB with the gain held from {blocks} blocks on")
            continue
        times.append(blocks)
        check.expect(blocks <= SETTLE_LIMIT_BLOCKS,
                     f"trial {trial}: first five blocks at {edge:+.2f} dB, median inside "
                     f"+/-{BAND_DB} dB with the gain held at {back[settled][3]} from {blocks} "
                     f"blocks after the walk back on (limit {SETTLE_LIMIT_BLOCKS})")
    times.sort()
    if times:
        print(f"settling of noise after the walk back over {len(times)} trials: median "
              f"{times[len(times) // 2]} blocks, worst {times[-1]} blocks")
    if spread:
        deviation = math.sqrt(sum(value * value for value in spread) / spread_dof)
        print(f"block-to-block spread of the noise power at the edge: {deviation:.2f} dB RMS")


def check_attack(check, run_dir):
    """Replay the AGC on each attack trial and time the return inside the fast band."""
    trials = {}
    with open(os.path.join(run_dir, "attack.txt"), encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            trial, kind, saturating, phase, block, power, gain, target, rise_db = words
            trials.setdefault(int(trial), []).append(
                (kind, saturating == "1", phase, int(block), int(power), int(gain), int(target),
                 float(rise_db)))
    check.expect(len(trials) > 0, f"{len(trials)} attack trials in attack.txt")
    for trial, rows in sorted(trials.items()):
        kind, saturating, _, _, _, _, target, rise_db = rows[0]
        _, _, fast_high, fast_low = thresholds(target)
        agc = Agc()
        step = GAIN_RESET
        mismatches = 0
        for _, _, _, block, power, gain, _, _ in rows:
            step = agc.block(power, step, target, False)
            if gain != step and mismatches == 0:
                check.fail(f"attack trial {trial} block {block}: gain {gain} after power {power}, "
                           f"model {step}")
                mismatches += 1
            step = gain
        lead = [row for row in rows if row[2] == "lead"]
        rise = [row for row in rows if row[2] == "rise"]
        if not lead or not rise:
            check.fail(f"attack trial {trial}: {len(lead)} lead and {len(rise)} rise blocks")
            continue
        lead_power, lead_gain = lead[-1][4], lead[-1][5]
        check.expect(fast_low <= lead_power <= fast_high and lead_gain - 2 * rise_db > 0,
                     f"attack trial {trial}: lead ends at {offset_db(lead_power, target):+.2f} dB "
                     f"with gain {lead_gain}, room for {2 * rise_db:.0f} steps down")

        # The gain read after a block applies from the next one on
        excess_db = rise_db + offset_db(lead_power, target)
        limit = math.ceil(excess_db / (ATTACK_MAX / 2)) + (1 if saturating else 0)
        inside = next((index for index, row in enumerate(rise) if row[4] <= fast_high), None)
        trace = " ".join(f"{offset_db(row[4], target):+.1f}/{row[5]}" for row in rise)
        if inside is None:
            check.fail(f"attack trial {trial}: {kind} {rise_db:.0f} dB up never back within "
                       f"+1 dB in {len(rise)} blocks (dB/gain {trace})")
            continue
        landing = rise[inside][4]
        check.expect(inside <= limit and landing >= fast_low,
                     f"attack trial {trial}: {kind} {excess_db:.2f} dB above the target"
                     f"{', saturating,' if saturating else ''} back within the fast band after "
                     f"{inside} blocks (limit {limit}) at {offset_db(landing, target):+.2f} dB, "
                     f"dB/gain per block {trace}")


def offset_db(power, target):
    return 10 * math.log10(max(power, 1) / (target << 16))


def main():
    arguments = sys.argv[1:]
    band_edges = "--band-edges" in arguments
    if band_edges:
        arguments.remove("--band-edges")
    settle = "--settle" in arguments
    if settle:
        arguments.remove("--settle")
    if len(arguments) != 1:
        sys.exit(__doc__)
    run_dir = arguments[0]
    print(f"check_ingress in {run_dir}")
    check = Checker()

    if settle:
        check_settle(check, run_dir)
        check_attack(check, run_dir)
        finish(check)
        return

    # Gain steps of 0.5 dB
    worst = max(abs(20 * math.log10((GAIN_TABLE[s + 1][0] << GAIN_TABLE[s + 1][1]) /
                                   (GAIN_TABLE[s][0] << GAIN_TABLE[s][1])) - 0.5)
                for s in range(GAIN_STEPS - 1))
    check.expect(worst < 0.001, f"gain steps within {worst:.5f} dB of 0.5 dB")

    inputs = read_rows(os.path.join(run_dir, "inputs.txt"))
    outputs = read_rows(os.path.join(run_dir, "outputs.txt"))
    drops = read_rows(os.path.join(run_dir, "overflow.txt"))
    resets = {row[0]: row[1] for row in read_rows(os.path.join(run_dir, "resets.txt"))}
    segments = sorted({row[0] for row in inputs} | {row[0] for row in outputs})
    check.expect(len(inputs) > 0, f"{len(inputs)} samples accepted")
    edges = {"upper": 0, "lower": 0}
    for segment in segments:
        seg_inputs = [row for row in inputs if row[0] == segment]
        seg_outputs = [row for row in outputs if row[0] == segment]
        seg_drops = [row for row in drops if row[0] == segment]
        balanced = check_segment(check, segment, seg_inputs, seg_outputs, seg_drops,
                                 resets.get(segment, math.inf), edges)
        if not balanced:
            check.fail(f"segment {segment}: samples in and out do not balance")
    print(f"windows exactly on the dead band's edges: {edges['upper']} upper, {edges['lower']} lower")
    if band_edges:
        for edge, count in edges.items():
            check.expect(count > 0, f"{count} windows exactly on the {edge} edge")
    finish(check)


def finish(check):
    if check.failures:
        print(f"FAIL check_ingress: {check.failures} failed")
        sys.exit(1)
    print("PASS check_ingress")


if __name__ == "__main__":
    main()
