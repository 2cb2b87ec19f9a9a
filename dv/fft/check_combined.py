#!/usr/bin/env python3
"""Check wr_fft's combined windows against models of the weighted power P."""

import argparse
import os
import sys

import numpy as np

LOAD_SHIFT = 10
SQNR_TARGET_DB = 50.0
PEAK_LIMIT = (1 << 32) - 1
LIMIT_NEAR = 0.02


def read_blocks(path, tag):
    """Yield (header fields, rows) for each block that starts with the tag."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    index = 0
    while index < len(lines):
        fields = lines[index].split()
        if not fields or fields[0] != tag:
            raise ValueError(f"{path}: line {index + 1}: expected a {tag} header")
        count = int(fields[-1]) if tag == "R" else 1 << int(fields[3])
        rows = np.array([[int(x) for x in line.split()]
                         for line in lines[index + 1:index + 1 + count]],
                        dtype=np.int64).reshape(-1, 4)
        yield fields[1:], rows
        index += 1 + count


def load(run_dir):
    windows = {}
    for fields, rows in read_blocks(os.path.join(run_dir, "fft_combined_windows.txt"), "W"):
        values = [int(x) for x in fields[:-1]]
        ident, channel, log2_points, first0, second0, first1, second1, search_range, \
            threshold, frame, combined, present = values
        windows[ident] = dict(channel=channel, log2=log2_points, scales=[(first0, second0),
                              (first1, second1)], range=search_range, threshold=threshold,
                              frame=frame, combined=combined, present=present, kind=fields[-1],
                              samples=rows)
    outputs = {}
    for fields, rows in read_blocks(os.path.join(run_dir, "fft_combined_outputs.txt"), "R"):
        ident, channel, hit, nco, peak, floor, exponent, weighted, shift0, shift1, exponent0, \
            exponent1, _ = [int(x) for x in fields]
        outputs[ident] = dict(channel=channel, hit=hit, nco=nco, peak=peak, floor=floor,
                              exponent=exponent, weighted=weighted, shifts=[shift0, shift1],
                              exponents=[exponent0, exponent1], bins=rows)
    return windows, outputs


def in_range_mask(window, points):
    bins = np.arange(points)
    distance = np.where(bins < points // 2, bins, points - bins)
    return distance <= (window["range"] >> (11 - window["log2"]))


def floor_log2_ratio(total, count):
    """floor(log2(total / count)) for positive integers, exactly."""
    result = total.bit_length() - count.bit_length()
    if result >= 0:
        if total < count << result:
            result -= 1
    elif total << -result < count:
        result -= 1
    return result


def floor_bins(power, in_range):
    """Peak of P in range and the bins left out of its floor: the peak and its neighbours in range."""
    points = power.size
    peak = int(np.argmax(np.where(in_range, power, -1.0)))
    left, right = (peak - 1) % points, (peak + 1) % points
    return peak, [peak] + [k for k in (left, right) if in_range[k]]


def noise_level(total, count):
    """floor(log2(total / count)) of a floor without the peak bins, a total of 0 taken as 1.

    With no floor bins the level is the position of the total's leading one.
    """
    total = max(int(total), 1)
    if count == 0:
        return total.bit_length() - 1
    return floor_log2_ratio(total, count)


def detection(power, in_range, threshold):
    """Peak, floor, hit, spread and interpolated frequency of one power spectrum."""
    points = power.size
    masked = np.where(in_range, power, -1.0)
    peak = int(np.argmax(masked))
    left, right = (peak - 1) % points, (peak + 1) % points
    excluded = [peak] + [k for k in (left, right) if in_range[k]]
    floor_sum = power[in_range].sum() - power[excluded].sum()
    floor_count = int(in_range.sum()) - len(excluded)
    ratio = (power[peak] * floor_count * 256.0) / (threshold * floor_sum) \
        if floor_sum > 0 else (np.inf if power[peak] > 0 and floor_count > 0 else 0.0)
    root_peak, root_left, root_right = np.sqrt(power[[peak, left, right]])
    if root_right >= root_left:
        fraction = root_right / (root_peak + root_right) if root_peak + root_right > 0 else 0.0
    else:
        fraction = -root_left / (root_peak + root_left)
    larger, smaller = max(root_left, root_right), min(root_left, root_right)
    spread = 2.0 * smaller * (root_peak + 2.0 * larger) / (3.0 * root_peak * larger) \
        if root_peak * larger > 0 else 0.0
    runner_up = np.sort(masked)[-2] if in_range.sum() > 1 else 0.0
    signed_peak = peak if peak < points // 2 else peak - points
    return dict(peak=power[peak], floor=floor_sum / floor_count if floor_count else 0.0,
                ratio=ratio, spread=spread, frequency=signed_peak + fraction,
                runner_up=runner_up)


def exact_model(window, output):
    """P from the unit's own bins, with exact floors, weights and lane shifts."""
    bins = output["bins"]
    points = bins.shape[0]
    in_range = in_range_mask(window, points)
    count = int(in_range.sum())
    active = [True, bool(window["combined"] and window["present"])]
    weighted, powers, totals, terms = [], [], [], []
    for lane in range(2):
        power = bins[:, 2 * lane] ** 2 + bins[:, 2 * lane + 1] ** 2
        total = int(power[in_range].sum())
        weighted.append(active[lane] and total > 0)
        powers.append(power)
        totals.append(total)
        if weighted[-1]:
            terms.append(power.astype(np.float64) * 4096.0 * count / total)
    combined = np.minimum(sum(terms), PEAK_LIMIT) if terms else np.zeros(points)

    # Lane levels for the shifts from each floor without the peak of P and its neighbours
    _, excluded = floor_bins(combined, in_range)
    floor_count = count - len(excluded)
    levels = []
    for lane in range(2):
        if weighted[lane]:
            noise = totals[lane] - int(sum(int(powers[lane][k]) for k in excluded))
            levels.append(2 * output["exponents"][lane] + noise_level(noise, floor_count))
        else:
            levels.append(None)
    lowest = min(level for level in levels if level is not None) if any(weighted) else 0
    shifts = [min(31, levels[lane] - lowest) if weighted[lane] else 0 for lane in range(2)]
    model = detection(combined, in_range, window["threshold"])
    model["saturated"] = int(np.sum(combined >= PEAK_LIMIT))
    model.update(weighted=int(weighted[0]) | int(weighted[1]) << 1, shifts=shifts,
                 levels=levels, log2=window["log2"])
    return model


def reference_lane(window, lane):
    """Spectrum of one lane's equalized window, in quantizer steps of its finer half."""
    points = 1 << window["log2"]
    first, second = window["scales"][lane]
    low = min(first, second)
    gain = np.ones(points)
    gain[: points // 2] = 2.0 ** (first - low)
    gain[points // 2:] = 2.0 ** (second - low)
    samples = window["samples"]
    signal = (samples[:, 2 * lane] + 1j * samples[:, 2 * lane + 1]) * gain
    return np.fft.fft(signal), low


def ideal_model(window):
    """P from NumPy's spectra of the quantized windows, and the raw sum in tap units."""
    points = 1 << window["log2"]
    in_range = in_range_mask(window, points)
    active = [True, bool(window["combined"] and window["present"])]
    terms, raw, levels, weighted = [], np.zeros(points), [], []
    for lane in range(2):
        spectrum, low = reference_lane(window, lane)
        power = np.abs(spectrum) ** 2
        mean = power[in_range].mean()
        if active[lane] and mean > 1e-9:
            terms.append(4096.0 * power / mean)
            raw += power * 4.0 ** (low + 3)
            weighted.append((power, low))
    combined = np.minimum(sum(terms), PEAK_LIMIT) if terms else np.zeros(points)
    _, excluded = floor_bins(combined, in_range)
    keep = in_range.copy()
    keep[excluded] = False
    for power, low in weighted:
        if keep.any():
            levels.append(np.log2(max(power[keep].mean(), 1e-9)) + 2 * low)
    model = detection(combined, in_range, window["threshold"])
    model["raw"] = detection(raw, in_range, window["threshold"])
    model["level_step"] = levels[1] - levels[0] if len(levels) == 2 else None
    return model


def measured_sqnr(window, output, lane):
    expected, low = reference_lane(window, lane)
    bins = output["bins"]
    spectrum = bins[:, 2 * lane] + 1j * bins[:, 2 * lane + 1]
    got = spectrum * 2.0 ** (output["exponents"][lane] - low - LOAD_SHIFT)
    power = np.sum(np.abs(expected) ** 2)
    if power == 0:
        return None
    error = np.sum(np.abs(got - expected) ** 2)
    return 10.0 * np.log10(power / error) if error > 0 else 200.0


def frequency_of(output, log2_points):
    nco = output["nco"] - (1 << 32) if output["nco"] >= 1 << 31 else output["nco"]
    return nco / 2.0 ** (28 - log2_points)


def expected_results(windows, models):
    """Apply the kept-hit rule per channel in window order.

    A hit whose peak is spread is sent as no hit and kept. The channel's next window, if it ends at
    most N frames later, is sent as a hit with the fields of the stronger of the two, unless it is
    itself a stronger spread hit and the kept hit has not been passed on; it is then kept instead.
    Peaks are compared only between windows that weight the same lanes, and otherwise the newer
    window is the stronger whenever it is a hit.
    A decision within 2% of a limit leaves the window, and the one that may take its kept hit,
    uncertain.
    """
    expected = {}
    kept = {}
    cases = dict(kept=0, passed=0, taken=0, lanes_differ=0)
    for ident, window in sorted(windows.items()):
        model = models[ident]
        if model is None:
            continue
        channel = window["channel"]
        hit = model["ratio"] > 1.0
        spread = model["spread"] > 1.0
        near_threshold = abs(model["ratio"] - 1.0) < LIMIT_NEAR
        near_spread = abs(model["spread"] - 1.0) < LIMIT_NEAR
        previous = kept.pop(channel, None)
        distance = (window["frame"] - previous["frame"]) % (1 << 16) if previous else 0
        entry = dict(hit=hit and not spread, source=ident, sure=True, source_sure=True)
        if previous is not None and 0 < distance <= 1 << window["log2"]:
            level, kept_level = model["peak"], models[previous["ident"]]["peak"]
            same_lanes = model["weighted"] == models[previous["ident"]]["weighted"]
            own = hit and (level >= kept_level or not same_lanes)
            passes = own and spread and not previous["passed"]
            entry["hit"] = not passes
            entry["source"] = ident if own else previous["ident"]
            entry["sure"] = previous["sure"] and not near_threshold and \
                (not same_lanes or abs(level - kept_level) > 0.02 * max(level, kept_level)) and \
                not (own and near_spread and not previous["passed"])
            if not same_lanes and entry["sure"]:
                cases["lanes_differ"] += 1
            entry["source_sure"] = entry["sure"]
            if entry["sure"]:
                cases["passed" if passes else "taken"] += 1
            if passes or not entry["sure"]:
                kept[channel] = dict(ident=ident, frame=window["frame"], passed=True,
                                     sure=entry["sure"] and passes)
        else:
            entry["sure"] = not near_threshold and not (hit and near_spread)
            if hit and spread and entry["sure"]:
                cases["kept"] += 1
            if (hit or near_threshold) and (spread or near_spread):
                kept[channel] = dict(ident=ident, frame=window["frame"], passed=False,
                                     sure=entry["sure"])
        expected[ident] = entry
    return expected, cases


class Checker:
    def __init__(self):
        self.failures = 0
        self.counts = dict(windows=0, hits=0, hit_skipped=0, frequencies=0, frequency_skipped=0,
                           ideal=0)
        self.worst = dict(peak=0.0, floor=0.0, frequency=0.0, ideal_frequency=0.0,
                          ideal_level=0.0)
        self.sqnr = {0: {}, 1: {}}

    def fail(self, message):
        print(f"FAIL: {message}")
        self.failures += 1

    def check(self, ident, window, output, entry, model, ideal):
        """Compare a result with the window whose fields it carries, the model's source."""
        self.counts["windows"] += 1
        points = 1 << window["log2"]
        tag = f"window {ident} ({window['kind']})"
        if not entry["source_sure"]:
            self.counts["hit_skipped"] += 1
            print(f"{tag}: hit {output['hit']}, not compared (near a limit in the kept window)")
            return

        # Weights, shifts and the exponent field
        if output["weighted"] != model["weighted"]:
            self.fail(f"{tag}: lanes weighted {output['weighted']:02b}, model "
                      f"{model['weighted']:02b}")
        if output["shifts"] != model["shifts"]:
            self.fail(f"{tag}: lane shifts {output['shifts']}, model {model['shifts']} "
                      f"(levels {model['levels']})")
        if output["exponent"] != 0:
            self.fail(f"{tag}: exponent {output['exponent']} in a combined result")

        # Peak and floor in units of 1/4,096 of a floor, each rounded down
        peak_error = output["peak"] - model["peak"]
        peak_limit = 2.0 + model["peak"] * 2.0 ** -20
        self.worst["peak"] = max(self.worst["peak"], abs(peak_error))
        if abs(peak_error) > peak_limit:
            self.fail(f"{tag}: peak {output['peak']}, model {model['peak']:.2f}")
        tied = model["runner_up"] >= model["peak"] * (1.0 - 1e-5) and model["peak"] > 0
        if not tied:
            floor_error = output["floor"] - model["floor"]
            self.worst["floor"] = max(self.worst["floor"], abs(floor_error))
            if abs(floor_error) > 3.0 + model["floor"] * 2.0 ** -19:
                self.fail(f"{tag}: floor {output['floor']}, model {model['floor']:.2f}")

        # Hit, after the kept-hit rule, unless it sits within 2% of a limit
        if not entry["sure"]:
            self.counts["hit_skipped"] += 1
        else:
            self.counts["hits"] += 1
        if entry["sure"] and bool(output["hit"]) != entry["hit"]:
            self.fail(f"{tag}: hit {output['hit']}, model {int(entry['hit'])} (ratio "
                      f"{model['ratio']:.3f}, spread {model['spread']:.3f})")

        # Interpolation on the square root of P
        frequency = frequency_of(output, window["log2"])
        if tied or model["peak"] == 0:
            self.counts["frequency_skipped"] += 1
        else:
            self.counts["frequencies"] += 1
            error = frequency - model["frequency"]
            self.worst["frequency"] = max(self.worst["frequency"], abs(error))
            if abs(error) > 0.01:
                self.fail(f"{tag}: frequency {frequency:.4f} bins, model "
                          f"{model['frequency']:.4f}")

        # Against NumPy's spectra of the quantized samples
        if model["peak"] > 0 and ideal["runner_up"] < 0.98 * ideal["peak"]:
            self.counts["ideal"] += 1
            error = frequency - ideal["frequency"]
            self.worst["ideal_frequency"] = max(self.worst["ideal_frequency"], abs(error))
            if abs(error) > 0.02:
                self.fail(f"{tag}: frequency {frequency:.4f} bins, NumPy {ideal['frequency']:.4f}")
            for name in ("peak", "floor"):
                if ideal[name] > 0:
                    relative = abs(output[name] - ideal[name]) / ideal[name]
                    self.worst["ideal_level"] = max(self.worst["ideal_level"], relative)
                    if relative > 0.01:
                        self.fail(f"{tag}: {name} {output[name]}, NumPy {ideal[name]:.1f}")
        if ideal["level_step"] is not None and model["weighted"] == 3:
            step = output["shifts"][1] - output["shifts"][0]
            if abs(step - ideal["level_step"]) > 1.0 + 1e-3:
                self.fail(f"{tag}: lane 1 floor {step} powers of two over lane 0's, NumPy "
                          f"{ideal['level_step']:.3f}")

        source = "" if entry["source"] == ident else f", fields of window {entry['source']}"
        print(f"{tag}: {points} points, hit {output['hit']} (ratio {model['ratio']:8.3f}, spread "
              f"{model['spread']:.3f}), lanes {output['weighted']:02b}, shifts "
              f"{output['shifts'][0]}/{output['shifts'][1]}, peak {output['peak']} (model "
              f"{model['peak']:.1f}), floor {output['floor']} (model {model['floor']:.1f}), "
              f"frequency {frequency:9.3f} (model {model['frequency']:9.3f}){source}")

    def spectra(self, window, output, model):
        """Each weighted lane's spectrum against NumPy."""
        points = 1 << window["log2"]
        for lane in range(2):
            if model["weighted"] >> lane & 1:
                value = measured_sqnr(window, output, lane)
                if value is not None:
                    self.sqnr[lane].setdefault(points, []).append(value)

    def summary(self):
        counts, worst = self.counts, self.worst
        print(f"windows {counts['windows']}: hit decisions compared {counts['hits']}, skipped "
              f"near a limit {counts['hit_skipped']}")
        print(f"frequencies compared {counts['frequencies']}, skipped for tied peaks "
              f"{counts['frequency_skipped']}, worst {worst['frequency']:.4f} bin against the "
              f"model of the unit's bins (limit 0.01), {worst['ideal_frequency']:.4f} bin against "
              f"NumPy over {counts['ideal']} windows (limit 0.02)")
        print(f"worst peak error {worst['peak']:.2f}, worst floor error {worst['floor']:.2f} in "
              f"units of 1/4,096 floor; worst level error against NumPy "
              f"{100 * worst['ideal_level']:.3f}% (limit 1%)")
        for lane in range(2):
            for points in sorted(self.sqnr[lane]):
                values = self.sqnr[lane][points]
                print(f"lane {lane}: {points:5d} points, {len(values):3d} windows, SQNR worst "
                      f"{min(values):.1f} dB, mean {np.mean(values):.1f} dB")
            if 2048 in self.sqnr[lane] and min(self.sqnr[lane][2048]) < SQNR_TARGET_DB:
                self.fail(f"lane {lane}: SQNR at 2,048 points below {SQNR_TARGET_DB} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["combined", "absent", "dead", "kept_lanes"])
    parser.add_argument("run_dir")
    options = parser.parse_args()
    try:
        windows, outputs = load(options.run_dir)
    except (OSError, ValueError) as error:
        print(f"FAIL: cannot read the run's records: {error}")
        return 1
    if not windows:
        print("FAIL: no windows recorded")
        return 1
    print(f"checking {len(windows)} combined windows ({options.mode})")
    checker = Checker()
    models, ideals = {}, {}
    for ident, window in sorted(windows.items()):
        output = outputs.get(ident)
        models[ident] = None
        if output is None:
            checker.fail(f"window {ident} has no output")
        elif output["bins"].shape[0] != 1 << window["log2"]:
            checker.fail(f"window {ident}: {output['bins'].shape[0]} bins, expected "
                         f"{1 << window['log2']}")
        else:
            models[ident] = exact_model(window, output)
            ideals[ident] = ideal_model(window)
    expected, cases = expected_results(windows, models)

    kinds = {}
    raw_hits = 0
    crossed = 0
    withheld = 0
    for ident, window in sorted(windows.items()):
        if models[ident] is None:
            continue
        output = outputs[ident]
        entry = expected[ident]
        model, ideal = models[entry["source"]], ideals[entry["source"]]
        checker.check(ident, window, output, entry, model, ideal)
        checker.spectra(window, output, models[ident])
        kinds.setdefault(window["kind"], []).append(output)
        model, ideal = models[ident], ideals[ident]
        if window["kind"].startswith("dead"):
            raw_hits += ideal["raw"]["ratio"] > 1.0
            crossed += model["ratio"] > 1.0
            withheld += model["ratio"] > 1.0 and not output["hit"]
            print(f"  raw sum in tap units: peak to floor {ideal['raw']['peak'] / ideal['raw']['floor']:.2f}, "
                  f"normalised: {ideal['peak'] / ideal['floor']:.2f}, threshold "
                  f"{window['threshold'] / 256:.1f}")
    checker.summary()
    print(f"kept-hit cases: kept {cases['kept']}, passed on {cases['passed']}, taken "
          f"{cases['taken']}, taken by a window that weights other lanes {cases['lanes_differ']}")

    # Cases that each mode must contain
    if options.mode == "combined":
        if not any(output["weighted"] == 3 for output in kinds.get("tones", [])):
            checker.fail("no window with both lanes weighted")
        if 2048 not in checker.sqnr[1]:
            checker.fail("no 2,048-point window with lane 1 weighted")
        saturated = [models[ident]["saturated"] for ident, window in windows.items()
                     if window["kind"] == "saturated" and models[ident] is not None]
        print(f"saturated windows: {len(saturated)}, bins of P at full scale {saturated}")
        if not saturated or min(saturated) == 0:
            checker.fail("a window meant to saturate P did not")
        if cases["kept"] == 0 or cases["taken"] == 0:
            checker.fail("the windows did not keep a hit and report it with a later window")
    elif options.mode == "kept_lanes":
        # Each pair keeps a hit and answers the next window, whose lanes differ from the kept one's
        pairs = 0
        for ident, window in sorted(windows.items()):
            if not window["kind"].startswith("next-") or models[ident] is None:
                continue
            previous = ident - 1
            output, kept = outputs[ident], outputs.get(previous)
            source = expected[ident]["source"]
            fuller = window["kind"].endswith("-full")
            print(f"window {ident} ({window['kind']}): lanes {models[ident]['weighted']:02b} after "
                  f"{models[previous]['weighted']:02b}, hit {output['hit']}, fields of window "
                  f"{source}, result lanes {output['weighted']:02b}")
            if kept is None or kept["hit"]:
                checker.fail(f"window {previous}: the hit before window {ident} was not kept")
                continue
            pairs += 1
            if expected[ident]["sure"] and output["weighted"] != models[source]["weighted"]:
                checker.fail(f"window {ident}: lanes weighted {output['weighted']:02b}, those of "
                             f"window {source} are {models[source]['weighted']:02b}")
            if fuller and expected[ident]["sure"] and source != ident:
                checker.fail(f"window {ident}: the fuller window's fields were not sent")
        if pairs == 0 or cases["lanes_differ"] == 0:
            checker.fail("no kept hit was taken by a window that weights other lanes")
    elif options.mode == "absent":
        expected = {"lane1-absent": 1, "lane1-zero": 1, "lane0-zero": 2, "both-zero": 0,
                    "absent-zero": 0}
        for kind, weighted in expected.items():
            if kind not in kinds:
                checker.fail(f"no {kind} window")
                continue
            for output in kinds[kind]:
                if output["weighted"] != weighted:
                    checker.fail(f"{kind}: lanes weighted {output['weighted']:02b}, expected "
                                 f"{weighted:02b}")
                if weighted == 0 and (output["hit"] or output["peak"] or output["floor"]):
                    checker.fail(f"{kind}: hit {output['hit']}, peak {output['peak']}, floor "
                                 f"{output['floor']} with no weighted lane")
            print(f"{kind}: {len(kinds[kind])} windows, lanes weighted {weighted:02b}")
    else:
        # A hit whose peak is spread is sent as no hit and kept for the channel's next window
        dead = [output for kind, items in kinds.items() if kind.startswith("dead")
                for output in items]
        print(f"dead lane: {crossed} of {len(dead)} live tones over the threshold on P, "
              f"{withheld} of them held back for a spread peak; the raw sum in tap units would "
              f"cross it in {raw_hits}")
        if not dead or crossed != len(dead):
            checker.fail("a live tone beside a dead lane stayed under the threshold")
    print(f"{'PASS' if checker.failures == 0 else 'FAIL'} combined NumPy check ({options.mode}): "
          f"{checker.failures} failures")
    return 0 if checker.failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
