#!/usr/bin/env python3
"""Check wr_fft bins and detection results against a NumPy model."""

import argparse
import os
import sys

import numpy as np

LOAD_SHIFT = 10
SQNR_TARGET_DB = 50.0
TARGET_POINTS = 2048


def read_blocks(path, tag):
    """Yield (header fields, rows) for each block that starts with the tag."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    index = 0
    while index < len(lines):
        fields = lines[index].split()
        if not fields or fields[0] != tag:
            raise ValueError(f"{path}: line {index + 1}: expected a {tag} header")
        header = [int(field) for field in fields[1:]]
        count = header[-1] if tag == "R" else 1 << header[2]
        rows = np.array([[int(x) for x in line.split()] for line in lines[index + 1:index + 1 + count]],
                        dtype=np.int64).reshape(-1, 2)
        yield header, rows
        index += 1 + count


def load(run_dir):
    windows = {}
    for header, rows in read_blocks(os.path.join(run_dir, "fft_windows.txt"), "W"):
        ident, channel, log2_points, scale_first, scale_second, search_range, threshold, \
            end_frame = header
        windows[ident] = dict(channel=channel, log2=log2_points, scale_first=scale_first,
                              scale_second=scale_second, range=search_range,
                              threshold=threshold, frame=end_frame, samples=rows)
    outputs = {}
    for header, rows in read_blocks(os.path.join(run_dir, "fft_outputs.txt"), "R"):
        ident, channel, hit, nco, peak, floor, exponent, _ = header
        outputs[ident] = dict(channel=channel, hit=hit, nco=nco, peak=peak, floor=floor,
                              exponent=exponent, bins=rows)
    return windows, outputs


def reference(window):
    """Spectrum of the equalized window, in quantizer steps of the finer half."""
    points = 1 << window["log2"]
    low = min(window["scale_first"], window["scale_second"])
    gain = np.ones(points)
    gain[: points // 2] = 2.0 ** (window["scale_first"] - low)
    gain[points // 2:] = 2.0 ** (window["scale_second"] - low)
    samples = window["samples"]
    signal = (samples[:, 0] + 1j * samples[:, 1]) * gain
    return np.fft.fft(signal), low


def measured(window, output, low):
    """Spectrum read by the post pass, rescaled to the reference's units."""
    bins = output["bins"]
    spectrum = bins[:, 0] + 1j * bins[:, 1]
    return spectrum * 2.0 ** (output["exponent"] - low - LOAD_SHIFT)


def check_sqnr(windows, outputs):
    by_size = {}
    failures = 0
    for ident, window in sorted(windows.items()):
        if ident not in outputs:
            print(f"FAIL: window {ident} has no output")
            failures += 1
            continue
        expected, low = reference(window)
        got = measured(window, outputs[ident], low)
        if got.size != expected.size:
            print(f"FAIL: window {ident}: {got.size} bins, expected {expected.size}")
            failures += 1
            continue
        error = np.sum(np.abs(got - expected) ** 2)
        power = np.sum(np.abs(expected) ** 2)
        sqnr = 10.0 * np.log10(power / error) if error > 0 else 200.0
        by_size.setdefault(1 << window["log2"], []).append(sqnr)
        print(f"window {ident:3d}: {1 << window['log2']:5d} points, scales "
              f"{window['scale_first']}/{window['scale_second']}, SQNR {sqnr:6.1f} dB")
    print("points  windows  worst SQNR  mean SQNR")
    for points in sorted(by_size):
        values = by_size[points]
        print(f"{points:6d}  {len(values):7d}  {min(values):7.1f} dB  {np.mean(values):6.1f} dB")
    if TARGET_POINTS not in by_size:
        print(f"FAIL: no {TARGET_POINTS}-point window")
        return 1
    worst = min(by_size[TARGET_POINTS])
    if worst < SQNR_TARGET_DB:
        print(f"FAIL: worst SQNR at {TARGET_POINTS} points {worst:.1f} dB, target {SQNR_TARGET_DB} dB")
        failures += 1
    else:
        print(f"SQNR at {TARGET_POINTS} points: worst {worst:.1f} dB, target {SQNR_TARGET_DB} dB")
    return failures


def model_detection(window):
    """Threshold test and magnitude-ratio interpolation in floating point."""
    spectrum, low = reference(window)
    points = spectrum.size
    power = np.abs(spectrum) ** 2
    bins = np.arange(points)
    distance = np.where(bins < points // 2, bins, points - bins)
    in_range = distance <= (window["range"] >> (11 - window["log2"]))
    masked = np.where(in_range, power, -1.0)
    peak = int(np.argmax(masked))
    left, right = (peak - 1) % points, (peak + 1) % points
    excluded = [peak] + [k for k in (left, right) if in_range[k]]
    floor_sum = power[in_range].sum() - power[excluded].sum()
    floor_count = int(in_range.sum()) - len(excluded)
    ratio = (power[peak] * floor_count * 256.0) / (window["threshold"] * floor_sum) \
        if floor_sum > 0 else np.inf
    root_peak, root_left, root_right = np.sqrt(power[[peak, left, right]])
    if root_right >= root_left:
        fraction = root_right / (root_peak + root_right) if root_peak + root_right > 0 else 0.0
    else:
        fraction = -root_left / (root_peak + root_left)
    signed_peak = peak if peak < points // 2 else peak - points
    runner_up = np.sort(masked)[-2] if in_range.sum() > 1 else 0.0
    larger, smaller = max(root_left, root_right), min(root_left, root_right)
    spread = 2.0 * smaller * (root_peak + 2.0 * larger) / (3.0 * root_peak * larger) \
        if root_peak * larger > 0 else 0.0
    return dict(hit=ratio > 1.0, ratio=ratio, frequency=signed_peak + fraction,
                peak=power[peak], floor=floor_sum / floor_count if floor_count else 0.0,
                tie=runner_up >= 0.98 * power[peak], low=low, spread=spread,
                log2=window["log2"])


def expected_results(windows):
    """Model every window, then apply the kept-hit rule per channel in window order.

    A hit whose peak is spread is reported as no hit and kept. The channel's next window, if it
    ends at most N frames later, reports a hit with the stronger peak of the two, unless it is
    itself a stronger spread hit and the kept hit has not been passed on yet; it is then kept in
    its place. A decision within 2% of a limit makes the window, and the window that may take
    its kept hit, uncertain.
    """
    expected = {}
    kept = {}
    cases = dict(kept=0, passed=0, taken=0, stale=0)
    for ident, window in sorted(windows.items()):
        model = model_detection(window)
        channel = window["channel"]
        entry = dict(model=model, hit=model["hit"], source=model, hit_sure=True, source_sure=True)
        near_threshold = abs(model["ratio"] - 1.0) < 0.02
        near_spread = abs(model["spread"] - 1.0) < 0.02
        spread = model["spread"] > 1.0
        previous = kept.pop(channel, None)
        distance = (window["frame"] - previous["frame"]) % (1 << 16) if previous else 0
        if previous is not None and 0 < distance <= 1 << window["log2"]:
            level = model["peak"] * 4.0 ** model["low"]
            kept_level = previous["model"]["peak"] * 4.0 ** previous["model"]["low"]
            near_level = abs(level - kept_level) <= 0.02 * max(level, kept_level)
            own = model["hit"] and level >= kept_level
            passes = own and spread and not previous["passed"]
            entry["hit"] = not passes
            entry["source"] = model if own else previous["model"]
            sure = previous["sure"] and not near_threshold and not near_level and \
                not (own and near_spread and not previous["passed"])
            entry["hit_sure"] = entry["source_sure"] = sure
            if sure:
                cases["passed" if passes else "taken"] += 1
            if passes or not sure:
                kept[channel] = dict(frame=window["frame"], model=model, sure=sure and passes,
                                     passed=True)
        else:
            if previous is not None and previous["sure"]:
                cases["stale"] += 1
            keep = model["hit"] and spread
            if keep and entry_sure_keep(model, near_threshold, near_spread):
                cases["kept"] += 1
            entry["hit"] = model["hit"] and not keep
            entry["hit_sure"] = not near_threshold and not (model["hit"] and near_spread)
            if (model["hit"] or near_threshold) and (spread or near_spread):
                kept[channel] = dict(frame=window["frame"], model=model,
                                     sure=entry["hit_sure"], passed=False)
        expected[ident] = entry
    return expected, cases


def entry_sure_keep(model, near_threshold, near_spread):
    return model["hit"] and not near_threshold and not near_spread


def check_detect(windows, outputs):
    failures = 0
    compared = dict(hit=0, frequency=0, level=0)
    skipped = dict(hit=0, frequency=0, source=0)
    kept_hits = 0
    worst = dict(frequency=0.0, peak=0.0, floor=0.0)
    expected, cases = expected_results(windows)
    for ident, window in sorted(windows.items()):
        output = outputs.get(ident)
        if output is None:
            print(f"FAIL: window {ident} has no output")
            failures += 1
            continue
        entry = expected[ident]
        model = entry["source"]
        log2_points = model["log2"]
        nco = output["nco"] - (1 << 32) if output["nco"] >= 1 << 31 else output["nco"]
        frequency = nco / 2.0 ** (28 - log2_points)
        unit = 2.0 ** (2 * (output["exponent"] - model["low"] - LOAD_SHIFT))
        if model is not entry["model"]:
            kept_hits += 1

        # Hit decision, unless the model sits within 2% of the threshold or the spread limit
        if not entry["hit_sure"]:
            skipped["hit"] += 1
        else:
            compared["hit"] += 1
            if bool(output["hit"]) != entry["hit"]:
                print(f"FAIL: window {ident}: hit {output['hit']}, model {int(entry['hit'])} "
                      f"(ratio {entry['model']['ratio']:.3f}, spread "
                      f"{entry['model']['spread']:.3f})")
                failures += 1
        if not entry["source_sure"]:
            skipped["source"] += 1
            continue

        # Interpolated frequency, unless two bins tie for the peak
        if model["tie"]:
            skipped["frequency"] += 1
        else:
            compared["frequency"] += 1
            error = frequency - model["frequency"]
            worst["frequency"] = max(worst["frequency"], abs(error))
            if abs(error) > 0.02:
                print(f"FAIL: window {ident}: frequency {frequency:.4f} bins, model "
                      f"{model['frequency']:.4f}")
                failures += 1

        # Peak and floor levels at the block exponent
        compared["level"] += 1
        peak_error = abs(output["peak"] * unit - model["peak"]) / max(model["peak"], 1e-9)
        worst["peak"] = max(worst["peak"], peak_error)
        if peak_error > 0.01:
            print(f"FAIL: window {ident}: peak {output['peak'] * unit:.1f}, model {model['peak']:.1f}")
            failures += 1
        if model["floor"] > 0:
            floor_error = abs(output["floor"] * unit - model["floor"]) / model["floor"]
            worst["floor"] = max(worst["floor"], floor_error)
            if floor_error > 0.01:
                print(f"FAIL: window {ident}: floor {output['floor'] * unit:.2f}, model "
                      f"{model['floor']:.2f}")
                failures += 1
        elif output["floor"] != 0:
            print(f"FAIL: window {ident}: floor {output['floor']} with no floor bins")
            failures += 1
        print(f"window {ident:3d}: {1 << log2_points:5d} points, hit {output['hit']} "
              f"(model ratio {model['ratio']:8.3f}, spread {model['spread']:.3f}), frequency "
              f"{frequency:9.3f} bins (model {model['frequency']:9.3f})")
    print(f"hit decisions compared {compared['hit']}, skipped near the threshold or the spread "
          f"limit {skipped['hit']}")
    print(f"kept hits reported with the next window {kept_hits}, windows whose reported peak was "
          f"uncertain {skipped['source']}")
    print(f"kept-hit cases: kept {cases['kept']}, passed on {cases['passed']}, taken "
          f"{cases['taken']}, stale {cases['stale']}")
    if min(cases.values()) == 0 or kept_hits == 0:
        print("FAIL: the windows did not exercise every kept-hit case")
        failures += 1
    print(f"frequencies compared {compared['frequency']}, skipped for tied peaks "
          f"{skipped['frequency']}, worst error {worst['frequency']:.4f} bin (limit 0.02)")
    print(f"levels compared {compared['level']}, worst peak error {100 * worst['peak']:.3f}%, "
          f"worst floor error {100 * worst['floor']:.3f}% (limit 1%)")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["sqnr", "detect"])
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
    print(f"checking {len(windows)} windows ({options.mode})")
    failures = check_sqnr(windows, outputs) if options.mode == "sqnr" else \
        check_detect(windows, outputs)
    print(f"{'PASS' if failures == 0 else 'FAIL'} fft_{options.mode} NumPy check: "
          f"{failures} failures")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
