#!/usr/bin/env python3
"""Test runner"""

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time

BUILD_TIMEOUT = 3600
CHECK_MARGIN = 120
CYCLES = re.compile(r"([0-9][0-9,]*) cycles")

print_lock = threading.Lock()
running = set()
shared_builds = []


def say(text):
    with print_lock:
        print(text, flush=True)


def read_known_issues(path):
    issues = {}
    if not os.path.exists(path):
        return issues
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            issues[name] = reason.strip() or "no reason given"
    return issues


def kill_session(session):
    """Kill every process of a test's session, including those that timeout moved to groups of their own."""
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            if os.getsid(int(entry)) == session:
                os.kill(int(entry), signal.SIGKILL)
        except (ProcessLookupError, PermissionError):
            pass


def run_make(target, log, limit, extra):
    """Run one make target into the log; return (exit status, timed out, processor seconds)."""
    command = ["make", "--no-print-directory", target] + extra
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    running.add(process)

    # Reap make with wait4, whose usage holds every process that make and its shells waited for
    expired = threading.Event()

    def expire():
        expired.set()
        kill_session(process.pid)

    timer = threading.Timer(limit, expire)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    finally:
        timer.cancel()
        running.discard(process)
    processor = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return -signal.SIGKILL, True, processor
    return process.returncode, False, processor


def stop(number, _frame):
    """End every running test with the runner, because each runs in a session of its own."""
    for process in list(running):
        kill_session(process.pid)
    say(f"stopped by signal {number}")
    os._exit(1)


def last_error(log_path):
    reason = ""
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if line.startswith("error:"):
                reason = line[len("error:"):].strip()
    return reason


def cycle_count(run_dir):
    count = None
    for name in ("sim.log", "post.log"):
        path = os.path.join(run_dir, name)
        if not os.path.exists(path):
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = CYCLES.search(line)
                if match:
                    count = int(match.group(1).replace(",", ""))
    return count


def tail(path, lines):
    """Last lines of a log, without make's own lines."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = [line.rstrip() for line in handle
                if not line.startswith(("$ make", "make[", "make:"))]
    return text[-lines:]


def run_build(build, name, options):
    """Build a shared folder once, with every core, through the build of its first test."""
    log_path = os.path.join(options.run_root, f"build-{build}.log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    extra = [f"SIM={options.sim}", f"BUILD_JOBS={options.cores}", f"RUN_ROOT={options.run_root}"]
    say(f"start build {build} (through {name})")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        status, timed_out, processor = run_make(f"build-{name}", log, BUILD_TIMEOUT, extra)
    seconds = time.monotonic() - start
    if timed_out:
        reason = f"build {build} stopped after {seconds:.0f} s"
    elif status != 0:
        reason = last_error(log_path) or f"build {build} failed with status {status}"
    else:
        reason = ""
    return {"build": build, "passed": not reason, "reason": reason, "seconds": seconds,
            "processor": processor, "log": log_path}


def run_test(name, limit, build, options):
    log_path = os.path.join(options.run_root, f"{name}.log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)

    # A shared build is made once by run_build, and its tests only run it
    extra = [f"SIM={options.sim}", f"BUILD_JOBS={options.build_jobs}", f"RUN_ROOT={options.run_root}"]
    if build:
        extra.append("SKIP_BUILD=1")
    say(f"start {name}")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        status, timed_out, build_processor = (0, False, 0.0) if build else \
            run_make(f"build-{name}", log, BUILD_TIMEOUT, extra)
        run_processor = 0.0
        if status == 0:
            status, timed_out, run_processor = run_make(f"run-{name}", log, limit + CHECK_MARGIN, extra)
            stage = "run"
        else:
            stage = "build"
    seconds = time.monotonic() - start
    passed = status == 0 and not timed_out
    if passed:
        reason = ""
    elif timed_out:
        reason = f"{stage} stopped after {seconds:.0f} s"
    else:
        reason = last_error(log_path) or f"{stage} failed with status {status}"
    return {
        "name": name,
        "passed": passed,
        "reason": reason,
        "seconds": seconds,
        "build_processor": build_processor,
        "run_processor": run_processor,
        "cycles": cycle_count(os.path.join(options.run_root, name)) if stage == "run" else None,
        "log": log_path,
    }


def read_results(path, names):
    """Results of the named tests in a file of write_results, if it exists."""
    results = []
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                name, verdict, seconds, log, reason = line.rstrip("\n").split("\t")
                if name in names:
                    results.append({"name": name, "passed": verdict == "pass", "reason": reason,
                                    "seconds": float(seconds), "cycles": None, "from": path,
                                    "log": log if log and os.path.exists(log) else None})
    return results


def write_results(path, results):
    with open(path, "w", encoding="utf-8") as handle:
        for result in results:
            verdict = "pass" if result["passed"] else "fail"
            handle.write(f"{result['name']}\t{verdict}\t{result['seconds']:.1f}\t{result['log'] or ''}\t"
                         f"{result['reason']}\n")


def report(result, known):
    figures = f"{result['seconds']:7.1f} s"
    if "run_processor" in result:
        figures += f"  processor {result['build_processor']:.1f} s build, {result['run_processor']:.1f} s run"
    if result["cycles"] is not None:
        figures += f"  {result['cycles']:,} cycles"
    if result.get("from"):
        figures += f"  verdict from {result['from']}"
    name = result["name"]
    if result["passed"]:
        say(f"pass  {name:<28} {figures}")
        return
    label = "known" if name in known else "FAIL "
    lines = [f"{label} {name:<28} {figures}  {result['reason']}"]
    if result["log"] and name not in known:
        lines += [f"      | {line}" for line in tail(result["log"], 12)]
    say("\n".join(lines))


def report_build(result):
    if result["passed"]:
        say(f"built {result['build']:<27} {result['seconds']:7.1f} s  processor {result['processor']:.1f} s")
        return
    lines = [f"FAIL  build {result['build']:<22} {result['seconds']:7.1f} s  {result['reason']}"]
    lines += [f"      | {line}" for line in tail(result["log"], 12)]
    say("\n".join(lines))


def schedule(tests, jobs, options, known):
    """Run the shared builds first and then the tests, longest time limit first, on jobs workers."""
    builds = {}
    longest = {}
    for name, limit, build in tests:
        if build:
            builds.setdefault(build, name)
            longest[build] = max(limit, longest.get(build, 0))

    # Start the builds whose tests have the longest time limits first, so that those tests can start early
    pending = [("build", build, builds[build]) for build in sorted(builds, key=lambda build: -longest[build])]
    pending += [("test", name, limit, build) for name, limit, build in
                sorted(tests, key=lambda test: -test[1])]
    built = {}
    results = []
    ready = threading.Condition()

    def runnable(task):
        return task[0] == "build" or not task[3] or task[3] in built

    def next_task():
        with ready:
            while pending:
                for index, task in enumerate(pending):
                    if runnable(task):
                        return pending.pop(index)
                ready.wait()
            return None

    def work():
        while (task := next_task()) is not None:
            if task[0] == "build":
                _, build, name = task
                result = {"build": build, "passed": False, "reason": "the runner failed",
                          "seconds": 0.0, "log": None}
                try:
                    result = run_build(build, name, options)
                except Exception as error:
                    result["reason"] = f"the runner failed: {error}"
                finally:
                    with ready:
                        built[build] = result
                        shared_builds.append(result)
                        ready.notify_all()
                if result["log"]:
                    report_build(result)
                else:
                    say(f"FAIL  build {build}: {result['reason']}")
                continue

            _, name, limit, build = task
            if build and not built[build]["passed"]:
                result = {"name": name, "passed": False, "reason": f"the shared build {build} failed",
                          "seconds": 0.0, "cycles": None, "log": None}
            else:
                try:
                    result = run_test(name, limit, build, options)
                except Exception as error:
                    result = {"name": name, "passed": False, "reason": f"the runner failed: {error}",
                              "seconds": 0.0, "cycles": None, "log": None}
            report(result, known)
            with ready:
                results.append(result)

    workers = [threading.Thread(target=work) for _ in range(jobs)]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()
    return results


def main():
    parser = argparse.ArgumentParser(description="Run tests in parallel and summarize them.")
    parser.add_argument("tests", nargs="*",
                        help="NAME:TIME_LIMIT_SECONDS, with :BUILD added for a shared build")
    parser.add_argument("--sim", required=True, help="the simulator, passed on to make as SIM")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--known-issues", default="dv/known_issues.txt")
    parser.add_argument("--run-root", default=os.path.join("build", "run"))
    parser.add_argument("--results", help="file to write every verdict into, one test a line")
    parser.add_argument("--take", help="verdicts of an earlier run, written by --results")
    parser.add_argument("--taken", default="",
                        help="tests, separated by commas, whose verdict --take gives if it holds one")
    options = parser.parse_args()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    tests = []
    for word in options.tests:
        name, _, rest = word.partition(":")
        limit, _, build = rest.partition(":")
        tests.append((name, int(limit or 300), build))
    known = read_known_issues(options.known_issues)

    # Share the cores between parallel builds
    options.cores = len(os.sched_getaffinity(0))
    jobs = max(1, min(options.jobs, len(tests)))
    options.build_jobs = max(1, options.cores // jobs)
    shared = sorted({build for _, _, build in tests if build})
    say(f"running {len(tests)} tests, {jobs} at a time, longest time limit first, simulator {options.sim}"
        + (f", shared builds {' '.join(shared)}" if shared else ""))

    # Take the verdicts of an earlier run on the same build, such as the coverage run's top-level cases
    names = {name for name, _, _ in tests}
    taken = read_results(options.take, names & set(options.taken.split(","))) if options.take else []
    for result in taken:
        report(result, known)
    if options.take:
        for name in sorted(names & set(options.taken.split(",")) - {result["name"] for result in taken}):
            say(f"note: {options.take} holds no verdict of {name}, so it runs here")
    tests = [test for test in tests if test[0] not in {result["name"] for result in taken}]

    results = taken + schedule(tests, jobs, options, known)

    # Fail a test that got no verdict or more than one, because a verdict must come from exactly one run
    for name in sorted(names):
        count = sum(result["name"] == name for result in results)
        if count != 1:
            reason = "no verdict from this run or a taken one" if count == 0 else f"{count} verdicts"
            results = [result for result in results if result["name"] != name]
            results.append({"name": name, "passed": False, "reason": reason, "seconds": 0.0,
                            "cycles": None, "log": None, "lost": True})
            report(results[-1], {})
    if options.results:
        write_results(options.results, results)

    # Summarize
    passed = failed = 0
    notes = []
    names = {result["name"] for result in results}
    for result in results:
        name = result["name"]
        if result["passed"]:
            passed += 1
            if name in known:
                notes.append(f"known issue: {name} passed, listed as: {known[name]}")
        elif name in known and not result.get("lost"):
            notes.append(f"known issue: {name} failed: {known[name]}")
        else:
            failed += 1
    for name, reason in known.items():
        if name not in names:
            notes.append(f"known issue: {name} (not a test): {reason}")
    for result in results:
        if not result["passed"] and (result["name"] not in known or result.get("lost")):
            notes.append(f"failed: {result['name']}: {result['reason']}")
    for note in notes:
        say(note)
    say(f"processor time: shared builds {sum(result.get('processor', 0.0) for result in shared_builds):.0f} s, "
        f"test builds {sum(result.get('build_processor', 0.0) for result in results):.0f} s, "
        f"runs {sum(result.get('run_processor', 0.0) for result in results):.0f} s")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
