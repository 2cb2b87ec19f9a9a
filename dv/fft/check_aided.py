#!/usr/bin/env python3
"""Check wr_fft's aided test bit for bit against a model of its post pass and finish."""

import argparse
import math
import os
import sys

PEAK_LIMIT = (1 << 32) - 1
WORD = 1 << 32


def load(path):
    jobs = []
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    index = 0
    while index < len(lines):
        head = lines[index].split()
        tail = lines[index + 1].split()
        if head[0] != "J" or tail[0] != "R":
            raise ValueError(f"line {index + 1}: expected a J and an R line")
        values = [int(x) for x in head[1:13]]
        job = dict(zip(["id", "channel", "log2", "range", "threshold", "frame", "combined",
                        "present", "aid_active", "aid_frequency", "aid_range",
                        "aid_threshold"], values))
        job["kind"] = head[13]
        result = [int(x) for x in tail[1:]]
        job["result"] = dict(zip(["hit", "nco", "peak", "floor", "exponent", "weighted",
                                  "shift0", "shift1", "aided", "exponent0", "exponent1"],
                                 result[:11]))
        count = result[11]
        if count != 1 << job["log2"]:
            raise ValueError(f"job {job['id']}: {count} bins for {1 << job['log2']} points")
        job["bins"] = [[int(x) for x in line.split()]
                       for line in lines[index + 2:index + 2 + count]]
        jobs.append(job)
        index += 2 + count
    return jobs


def signed_index(k, points):
    return k if k < points // 2 else k - points


def weighted_power(job, in_range):
    """P of every bin and the lanes weighted, as the unit forms them."""
    bins = job["bins"]
    points = len(bins)
    powers = [[row[0] ** 2 + row[1] ** 2 for row in bins],
              [row[2] ** 2 + row[3] ** 2 for row in bins]]
    if not job["combined"]:
        return powers[0], 1, powers
    active = [True, bool(job["present"])]
    count = sum(in_range)
    terms = []
    weighted = 0
    for lane in range(2):
        total = sum(p for p, r in zip(powers[lane], in_range) if r)
        if not active[lane] or total == 0:
            continue
        weighted |= 1 << lane

        # Divisor aligned to 32 bits, quotient cut to 24 bits with the rest in the shift
        lead = total.bit_length() - 1
        divisor = total << (31 - lead) if lead <= 31 else total >> (lead - 31)
        quotient = (count << 56) // divisor
        cut = quotient.bit_length() - 24
        gain = quotient >> cut
        shift = 13 + lead - cut
        terms.append([(p * gain) >> shift for p in powers[lane]])
    power = [min(PEAK_LIMIT, sum(term[k] for term in terms)) for k in range(points)]
    return power, weighted, powers


def peak_of(power, allowed):
    best = None
    for k, ok in enumerate(allowed):
        if ok and (best is None or power[k] > power[best]):
            best = k
    return best


def finish_fields(power, peak, log2_points):
    """nco_word and spread flag of a selected peak and its neighbours."""
    points = len(power)
    left, right = (peak - 1) % points, (peak + 1) % points
    centre_root = math.isqrt(power[peak])
    left_root = math.isqrt(power[left])
    right_root = math.isqrt(power[right])
    if right_root >= left_root:
        total = centre_root + right_root
        fraction = (right_root << 16) // total if total else 0
    else:
        fraction = -((left_root << 16) // (centre_root + left_root))
    nco = ((signed_index(peak, points) << 16) + fraction) << (12 - log2_points)
    larger, smaller = max(left_root, right_root), min(left_root, right_root)
    spread = 2 * smaller * (centre_root + 2 * larger) > 3 * centre_root * larger
    return nco % WORD, spread


def model_window(job):
    """The window's own selection, fields and test decisions."""
    log2_points = job["log2"]
    points = 1 << log2_points
    limit = job["range"] >> (11 - log2_points)
    in_range = [abs(signed_index(k, points)) <= limit for k in range(points)]
    power, weighted, _ = weighted_power(job, in_range)

    # Full test
    peak = peak_of(power, in_range)
    left, right = (peak - 1) % points, (peak + 1) % points
    excluded = {peak} | {k for k in (left, right) if in_range[k]}
    floor_sum = sum(power[k] for k in range(points) if in_range[k] and k not in excluded)
    floor_count = sum(in_range) - len(excluded)
    full_hit = floor_count > 0 and \
        power[peak] * floor_count * 256 > job["threshold"] * floor_sum

    # Aided bins around the rounded centre
    aided_bins = [False] * points
    if job["aid_active"]:
        frequency = job["aid_frequency"] - WORD if job["aid_frequency"] >= 1 << 31 \
            else job["aid_frequency"]
        centre = (frequency + (1 << (27 - log2_points))) >> (28 - log2_points)
        half_width = job["aid_range"] >> (11 - log2_points)
        aided_bins = [in_range[k] and centre - half_width <= signed_index(k, points)
                      <= centre + half_width for k in range(points)]
    aided_peak = peak_of(power, aided_bins)
    aided_hit = aided_peak is not None and floor_count > 0 and \
        power[aided_peak] * floor_count * 256 > job["aid_threshold"] * floor_sum

    if full_hit:
        selected, hit, aided = peak, True, False
    elif aided_hit:
        selected, hit, aided = aided_peak, True, True
    else:
        selected, hit, aided = peak, False, False
    nco, spread = finish_fields(power, selected, log2_points)
    floor_level = min(PEAK_LIMIT, floor_sum // floor_count) if floor_count else 0
    exponent = 0 if job["combined"] else job["result"]["exponent0"]
    return dict(hit=hit, aided=aided, spread=spread, nco=nco, peak=power[selected],
                floor=floor_level, exponent=exponent, weighted=weighted, full_hit=full_hit,
                aided_hit=aided_hit, aided_bins=sum(aided_bins), level=power[selected] << (2 * exponent))


def expected_results(jobs):
    """Apply the kept-hit rules to every window of a channel in order."""
    kept = {}
    expected = {}
    for job in jobs:
        own = model_window(job)
        channel = job["channel"]
        points = 1 << job["log2"]
        previous = kept.pop(channel, None)
        distance = (job["frame"] - previous["frame"]) % (1 << 16) if previous else 0
        report = dict(own)
        report["case"] = "own"
        if previous is not None and 0 < distance <= points:
            if own["weighted"] == previous["weighted"]:
                newer = own["hit"] and own["level"] >= previous["level"]
            else:
                newer = own["hit"]
            if newer and own["spread"] and not previous["passed"]:
                report.update(hit=False, aided=False, case="passed")
                kept[channel] = dict(own, frame=job["frame"], passed=True)
            elif newer:
                report.update(hit=True, case="taken_newer")
            else:
                report = dict(previous, case="taken_kept", hit=True)
        else:
            if previous is not None:
                report["case"] = "stale"
            if own["hit"] and own["spread"]:
                report.update(hit=False, aided=False, case="kept")
                kept[channel] = dict(own, frame=job["frame"], passed=False)
        expected[job["id"]] = (own, report)
    return expected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir")
    options = parser.parse_args()
    try:
        jobs = load(os.path.join(options.run_dir, "fft_aided.txt"))
    except (OSError, ValueError, IndexError) as error:
        print(f"FAIL: cannot read the run's record: {error}")
        return 1
    if not jobs:
        print("FAIL: no windows recorded")
        return 1
    print(f"checking {len(jobs)} windows of the aided test")
    expected = expected_results(jobs)
    failures = 0
    tally = {}

    def count(name, condition=True):
        tally[name] = tally.get(name, 0) + (1 if condition else 0)

    for job in jobs:
        own, report = expected[job["id"]]
        result = job["result"]
        fields = ["hit", "aided", "nco", "peak", "floor", "exponent", "weighted"]
        wrong = [name for name in fields if int(result[name]) != int(report[name])]
        if wrong:
            failures += 1
            print(f"FAIL: window {job['id']} ({job['kind']}, channel {job['channel']}, "
                  f"{1 << job['log2']} points, case {report['case']}): " +
                  ", ".join(f"{name} {result[name]} expected {int(report[name])}"
                            for name in wrong))
        else:
            print(f"window {job['id']:3d} {job['kind']:20s} {report['case']:11s} hit "
                  f"{result['hit']} aided {result['aided']} aided bins {own['aided_bins']:3d} "
                  f"full {int(own['full_hit'])} aided test {int(own['aided_hit'])}")
        count("aided hits sent", result["aided"] == 1 and report["aided"])
        count("aided-only windows", own["aided"])
        count("full and aided test both passing", own["full_hit"] and own["aided_hit"])
        count("aided jobs without aided bins", job["aid_active"] and own["aided_bins"] == 0)
        count("aided jobs with a part of the aided bins in range",
              job["aid_active"] and 0 < own["aided_bins"] <
              2 * (job["aid_range"] >> (11 - job["log2"])) + 1)
        count("spread aided peaks kept", report["case"] == "kept" and own["aided"])
        count("kept aided hits reported", report["case"] == "taken_kept" and report["aided"])
        count("aided hits passed on", report["case"] == "passed" and own["aided"])
        count("kept hits taken by a newer window", report["case"] == "taken_newer")
        count("stale kept hits", report["case"] == "stale")
        count("combined aided hits", job["combined"] and own["aided"])
        count("combined aided hits with lane 1 absent",
              job["combined"] and not job["present"] and own["aided"])
        count("windows without aid_active", not job["aid_active"])
    print("cases reached:")
    missing = 0
    for name, value in tally.items():
        print(f"  {name}: {value}")
        if value == 0:
            missing += 1
            print(f"FAIL: no window reached the case '{name}'")
    failures += missing
    print(f"{'PASS' if failures == 0 else 'FAIL'} fft_aided bit-exact check: {failures} failures")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
