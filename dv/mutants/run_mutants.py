#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = pathlib.Path(__file__).resolve().parents[2]
COLUMNS = ["id", "file", "line", "class", "old", "new", "test"]
COPIED = ["rtl", "dv", "sw", "tools", "Makefile"]
BUILD_LIMIT = 1800
RUN_MARGIN = 120
MAX_WAIVERS = 2
PROOFS = ROOT / "dv/mutants/equiv"

# Testbench and file list of each declared test
BENCHES = {}

# Variables of an outer make must not reach the copies
MAKE_ENVIRONMENT = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEFILES", "MAKE_TERMOUT", "MAKE_TERMERR")

print_lock = threading.Lock()
stopping = threading.Event()
usage = threading.local()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table(path):
    if not path.exists():
        raise SystemExit(f"error: no mutant table {path}")
    with open(path, encoding="utf-8", newline="") as handle:
        reader = csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        header = next(reader, None)
        if header != COLUMNS:
            raise SystemExit(f"error: {path} must start with the columns {' '.join(COLUMNS)}")
        rows = []
        for number, fields in enumerate(reader, start=2):
            if not fields or not "".join(fields).strip():
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"error: {path}:{number} has {len(fields)} columns, not {len(COLUMNS)}")
            row = dict(zip(COLUMNS, fields))
            if not row["line"].isdigit():
                raise SystemExit(f"error: {path}:{number} has no line number")
            row["line"] = int(row["line"])
            row["unit"] = unit_of(row["file"])
            rows.append(row)
    ids = [row["id"] for row in rows]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        raise SystemExit(f"error: {path} repeats {' '.join(repeated)}")
    return rows


def unit_of(path):
    parts = pathlib.PurePath(path).parts
    return parts[1].removeprefix("wr_") if len(parts) > 2 and parts[0] == "rtl" else ""


def read_waivers(path):
    """Waived survivors as id to reason, and the problems of the file."""
    waivers = {}
    problems = []
    if not path.exists():
        return waivers, [f"no waiver file {path}"]
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            problems.append(f"{path.name}:{number}: waiver of {name} gives no reason")
        waivers[name] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{path.name} waives {len(waivers)} mutants, at most {MAX_WAIVERS} are allowed")
    return waivers, problems


def declared_tests():
    """Declared tests with their time limits, from make."""
    result = subprocess.run(["make", "--no-print-directory", "list-tests"], cwd=ROOT,
                            env=clean_environment(), capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"error: make list-tests failed\n{result.stdout}{result.stderr}")
    tests = {}
    for text in result.stdout.splitlines():
        words = text.split()
        if len(words) == 4 and words[3].isdigit():
            tests[words[0]] = int(words[3])
            BENCHES[words[0]] = (words[1], words[2])
    return tests


def tests_of(row, tests):
    """Tests named by a row; @unit names every test of the unit."""
    names = []
    for word in filter(None, (word.strip() for word in row["test"].split(","))):
        if word.startswith("@"):
            names += [name for name in tests if name.startswith(word[1:] + "_")]
        else:
            names.append(word)
    return list(dict.fromkeys(names))


def clean_environment():
    environment = {name: value for name, value in os.environ.items() if name not in MAKE_ENVIRONMENT}
    return environment


def copied_items():
    """The sources a test needs, with every folder that holds a makefile the build reads."""
    result = subprocess.run(["make", "--no-print-directory", "--eval",
                             "mutant-makefiles: ; @echo $(MAKEFILE_LIST)", "mutant-makefiles"],
                            cwd=ROOT, env=clean_environment(), capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"error: make cannot read the build\n{result.stdout}{result.stderr}")
    items = list(COPIED)
    for name in result.stdout.split():
        path = pathlib.Path(name)
        path = path.resolve().relative_to(ROOT) if path.is_absolute() else path
        if path.parts and path.parts[0] not in items and path.parts[0] != "build":
            items.append(path.parts[0])
    return items


def make_copy(folder, items):
    """A fresh copy of the sources that a test needs."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in items:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, folder / name, symlinks=True,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        elif source.exists():
            shutil.copy2(source, folder / name)
        else:
            raise FileNotFoundError(f"{source} is missing")


def run_make(folder, target, log, limit, options):
    """Run one make target in a copy; return (exit status, timed out)."""
    command = ["make", "--no-print-directory", target, f"SIM={options.sim}",
               f"BUILD_JOBS={options.build_jobs}"]
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, env=clean_environment(),
                               start_new_session=True)
    return reap(process, time.monotonic() + limit)


def reap(process, deadline):
    """Wait for a process until the deadline; return (exit status, timed out).

    The processor time of the process and of everything it waited for is added to the thread's count."""
    timed_out = False
    while True:
        pid, status, resources = os.wait4(process.pid, 0 if timed_out else os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline or stopping.is_set():
            os.killpg(process.pid, signal.SIGKILL)
            timed_out = True
        else:
            time.sleep(0.05)
    process.returncode = os.waitstatus_to_exitcode(status)
    usage.processor = getattr(usage, "processor", 0.0) + resources.ru_utime + resources.ru_stime
    return (-signal.SIGKILL, True) if timed_out else (process.returncode, False)


def read_text(path):
    return path.read_text(errors="replace") if path.exists() else ""


def run_test(folder, test, limit, log, options):
    """Build and run one test in a copy, and judge the outcome."""
    status, timed_out = run_make(folder, f"build-{test}", log, BUILD_LIMIT, options)
    if timed_out:
        return "time-out", f"{test}: build stopped after {BUILD_LIMIT} s"
    if status != 0:
        return "build error", f"{test} did not build"

    wall = options.time_limit or 2 * limit + RUN_MARGIN
    status, timed_out = run_make(folder, f"run-{test}", log, wall, options)
    if timed_out:
        return "time-out", f"{test}: run stopped after {wall} s"
    if status == 0:
        return "passed", test

    output = read_text(pathlib.Path(log.name)).rpartition(f" run-{test} ")[2]
    simulation = read_text(folder / "build" / "run" / test / "sim.log")
    if re.search(r"^FAIL\b", simulation, re.MULTILINE):
        if re.search(r"assertion failed", simulation, re.IGNORECASE):
            return "killed", f"{test}: assertion"
        if re.search(r"^ERROR.*watchdog", simulation, re.MULTILINE):
            return "killed", f"{test}: watchdog"
        return "killed", f"{test}: check"
    if re.search(r"assertion failed", simulation, re.IGNORECASE):
        return "killed", f"{test}: assertion"
    if "timed out after" in output:
        return "time-out", f"{test}: reached its time limit of {limit} s"
    if re.search(r"error: check of \S+ failed", output):
        return "killed", f"{test}: check"
    reason = [text for text in output.splitlines() if text.startswith("error:")]
    return "error", f"{test}: {reason[-1][6:].strip() if reason else f'make failed with status {status}'}"


def judge(row, tests, baseline, options):
    """Apply one mutant to its own copy and run its tests until one kills it."""
    start = time.monotonic()
    name = row["id"]
    folder = options.work / name
    result = {"row": row, "verdict": "", "detail": "", "seconds": 0.0, "processor": 0.0}
    usage.processor = 0.0

    def done(verdict, detail):
        result.update(verdict=verdict, detail=detail, seconds=time.monotonic() - start,
                      processor=usage.processor)
        return result

    make_copy(folder, options.items)
    target = folder / row["file"]
    if not target.exists():
        return done("line gone", f"{row['file']} is gone")
    lines = target.read_text().splitlines(keepends=True)
    number = row["line"]

    # Follow a line that moved, as long as its old text stands exactly once in the file
    if number > len(lines) or lines[number - 1].strip() != row["old"].strip():
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"].strip()]
        if not places:
            return done("line gone", f"{row['file']} no longer holds the old text of line {number}")
        if len(places) > 1:
            return done("error", f"the old text of {row['file']}:{number} stands on lines "
                        f"{', '.join(str(place) for place in places)}, so the row must name one")
        say(f"note: {name}: the old text of {row['file']}:{number} is now on line {places[0]}")
        number = places[0]
    if row["new"].strip() == row["old"].strip():
        return done("error", "the new text equals the old text")
    names = tests_of(row, tests)
    unknown = [test for test in names if test not in tests]
    if not names or unknown:
        return done("error", f"no such test: {' '.join(unknown) or row['test']}")
    failing = [test for test in names if baseline.get(test) != "passed"]
    if failing:
        return done("error", f"{' '.join(failing)} fails without the mutant")
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"].strip() + "\n"
    target.write_text("".join(lines))

    say(f"start {name} on {row['file']}:{number} with {', '.join(names)}")
    outcomes = []
    with open(options.work / f"{name}.log", "w", encoding="utf-8") as log:
        for test in names:
            verdict, detail = run_test(folder, test, tests[test], log, options)
            outcomes.append((verdict, detail))
            if verdict in ("killed", "build error") or stopping.is_set():
                break

    # Drop the builds of a killed mutant, and keep the rest for a look
    if outcomes[-1][0] == "killed":
        shutil.rmtree(folder / "build" / "sim", ignore_errors=True)
    for verdict in ("killed", "build error", "time-out", "error"):
        details = [detail for outcome, detail in outcomes if outcome == verdict]
        if details:
            return done(verdict, "; ".join(details))
    if (PROOFS / name).is_dir() and name in options.defer_proofs:
        return done("proof deferred", f"passed {', '.join(names)}; its proof in "
                    f"{(PROOFS / name).relative_to(ROOT)} does not run here "
                    f"(make mutants-equiv MUTANT_PROOFS={name})")
    if (PROOFS / name).is_dir() and not stopping.is_set():
        if prove_equivalent(name, options):
            return done("equivalent", f"passed {', '.join(names)}, proved equivalent in "
                        f"{(PROOFS / name).relative_to(ROOT)}")
        return done("survived", f"passed {', '.join(names)}, and its proof in "
                    f"{(PROOFS / name).relative_to(ROOT)} did not pass")
    return done("survived", f"passed {', '.join(names)}")


def prove_equivalent(name, options):
    """Run the survivor's equivalence proof, reusing a passing one whose inputs are unchanged."""
    with open(options.work / f"{name}.log", "a", encoding="utf-8") as log:
        command = [sys.executable, str(PROOFS / "prove.py"), "--reuse",
                   "--jobs", str(options.proof_jobs), name]
        log.write(f"$ {' '.join(command)}\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=clean_environment())
        status, _ = reap(process, float("inf"))
    return status == 0


def run_baseline(names, tests, options):
    """Run every named test once on an unchanged copy."""
    folder = options.work / "baseline"
    make_copy(folder, options.items)
    say(f"baseline: {len(names)} tests on an unchanged copy")
    results = {}
    processors = {}

    def one(test):
        usage.processor = 0.0
        with open(options.work / f"baseline-{test}.log", "w", encoding="utf-8") as log:
            verdict, detail = run_test(folder, test, tests[test], log, options)
        results[test] = verdict
        processors[test] = usage.processor
        label = "pass " if verdict == "passed" else "FAIL "
        say(f"{label} baseline {test} ({usage.processor:.1f} s processor)"
            + ("" if verdict == "passed" else f": {verdict}, {detail}"))

    # Run the tests of one testbench in turn, because they may share one build folder
    groups = {}
    for test in names:
        groups.setdefault(BENCHES.get(test, test), []).append(test)

    def chain(group):
        for test in group:
            one(test)

    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        list(pool.map(chain, groups.values()))
    say(f"baseline took {sum(processors.values()):.0f} s of processor time")
    return results


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant of the table to a copy and run its tests.")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--waivers", default=str(ROOT / "dv/mutants/waivers.txt"))
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--units", nargs="+", help="run only the rows of these units (dma or wr_dma)")
    parser.add_argument("--ids", nargs="+", help="run only these rows")
    parser.add_argument("--sim", required=True, help="the simulator, passed on to make as SIM")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--defer-proofs", nargs="*", default=[],
                        help="rows whose equivalence proof this run leaves to make mutants-equiv")
    parser.add_argument("--time-limit", type=int, default=0,
                        help="wall-clock limit of each test run in seconds (default: twice the test's own)")
    options = parser.parse_args()
    options.work = pathlib.Path(options.work).resolve()
    options.work.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    rows = read_table(pathlib.Path(options.table))
    if options.units:
        units = {unit.removeprefix("wr_") for unit in options.units}
        rows = [row for row in rows if row["unit"] in units]
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    if not rows:
        say("error: no mutant selected")
        return 1
    waivers, problems = read_waivers(pathlib.Path(options.waivers))
    options.defer_proofs = set(options.defer_proofs)
    for name in sorted(options.defer_proofs):
        if not (PROOFS / name).is_dir():
            problems.append(f"{name} is named for a deferred proof but has no proof in {PROOFS.relative_to(ROOT)}")
    tests = declared_tests()
    options.items = copied_items()

    cores = len(os.sched_getaffinity(0))
    options.jobs = max(1, min(options.jobs, len(rows)))
    options.build_jobs = max(1, cores // options.jobs)

    # Give each proof every core, because only a few rows reach a proof and the last one ends the run
    options.proof_jobs = cores
    say(f"mutants: {len(rows)} rows of {options.table}, {options.jobs} at a time, simulator {options.sim}")

    # Check that every named test passes without a mutant
    needed = sorted({test for row in rows for test in tests_of(row, tests) if test in tests})
    baseline = run_baseline(needed, tests, options) if needed else {}

    # Judge the mutants
    results = []

    def report(result):
        row = result["row"]
        verdict = result["verdict"]
        if verdict == "survived" and row["id"] in waivers:
            verdict = "waived"
        result["shown"] = verdict
        say(f"{row['id']:<5} {verdict:<12} {row['file']}:{row['line']:<5} {result['detail']}  "
            f"({result['seconds']:.0f} s, {result['processor']:.0f} s processor)")

    # Start the rows with a proof first, because each runs all its tests and then a proof of minutes
    started = sorted(rows, key=lambda row: not (PROOFS / row["id"]).is_dir())
    pool = ThreadPoolExecutor(max_workers=options.jobs)
    try:
        futures = [pool.submit(judge, row, tests, baseline, options) for row in started]
        for future in as_completed(futures):
            result = future.result()
            report(result)
            results.append(result)
    except KeyboardInterrupt:
        stopping.set()
        pool.shutdown(wait=True, cancel_futures=True)
        say("error: stopped")
        return 1
    pool.shutdown()
    order = [row["id"] for row in rows]
    results.sort(key=lambda result: order.index(result["row"]["id"]))

    # Keep the outcome beside the copies
    with open(options.work / "results.tsv", "w", encoding="utf-8") as handle:
        handle.write("id\tfile\tline\tverdict\tdetail\tseconds\tprocessor\n")
        for result in results:
            row = result["row"]
            handle.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{result['shown']}\t"
                         f"{result['detail']}\t{result['seconds']:.0f}\t{result['processor']:.0f}\n")

    # Summarize
    counts = {}
    for result in results:
        counts[result["shown"]] = counts.get(result["shown"], 0) + 1
    order = ["killed", "survived", "waived", "equivalent", "proof deferred", "build error", "line gone",
             "time-out", "error"]
    labels = {"equivalent": "equivalent (proved)"}
    say("summary: " + ", ".join(f"{counts.get(verdict, 0)} {labels.get(verdict, verdict)}"
                                for verdict in order))
    judged = sum(counts.get(verdict, 0) for verdict in ("killed", "survived", "waived", "time-out", "error"))
    if judged:
        say(f"score: {counts.get('killed', 0)} of {judged} mutants killed "
            f"({100.0 * counts.get('killed', 0) / judged:.1f}%), not counting rows whose line is gone, "
            f"that do not build or that are proved equivalent")

    for name in waivers:
        if name not in {result["row"]["id"] for result in results if result["shown"] == "waived"}:
            say(f"note: waiver of {name} matches no surviving mutant of this run")
    for result in results:
        if result["shown"] == "proof deferred":
            say(f"note: {result['row']['id']} survived its tests, and this run did not prove it "
                f"equivalent: {result['detail']}")
    for result in results:
        if result["shown"] == "build error":
            say(f"note: {result['row']['id']} does not build, so its row must leave the table")
        elif result["shown"] == "line gone":
            say(f"note: {result['row']['id']}: {result['detail']}, so its row must leave the table")

    failures = list(problems)
    for result in results:
        name = result["row"]["id"]
        if result["shown"] == "survived":
            failures.append(f"{name} survived {result['row']['test']} and is not waived")
        elif result["shown"] in ("build error", "line gone"):
            failures.append(f"{name}: {result['shown']}: {result['detail']}; take its row out of "
                            f"the table")
        elif result["shown"] in ("time-out", "error"):
            failures.append(f"{name}: {result['shown']}: {result['detail']}")
    for failure in failures:
        say(f"error: {failure}")
    say(f"mutants took {time.monotonic() - start:.0f} s")
    say("mutants " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
