#!/usr/bin/env python3
"""Equivalence proofs of surviving mutants.

Each folder dv/mutants/equiv/<id>/ holds <id>.eqy and mutate.sh, which writes the mutated copy of
the row's file into build/mutants_equiv/<id>/. The proof runs eqy from the repository root.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[3]
PROOFS = ROOT / "dv/mutants/equiv"
WORK = ROOT / "build/mutants_equiv"
TABLE = ROOT / "dv/mutants/mutants.tsv"


def say(text):
    print(text, flush=True)


def proof_ids():
    return sorted(path.name for path in PROOFS.iterdir()
                  if path.is_dir() and re.fullmatch(r"M\d+", path.name))


def tool_versions():
    versions = []
    for command in (["yosys", "-V"], ["eqy", "--version"]):
        try:
            result = subprocess.run(command, capture_output=True, text=True)
        except OSError as error:
            raise SystemExit(f"error: {command[0]} does not run: {error}")
        if result.returncode != 0:
            raise SystemExit(f"error: {command[0]} does not run")
        versions.append(result.stdout.strip())
    return versions


def digest(name, versions):
    """Digest of everything a proof reads: its folder, the files its .eqy names, the table, the tools."""
    hasher = hashlib.sha256()
    for version in versions:
        hasher.update(version.encode())
    files = sorted((PROOFS / name).iterdir())
    files += [TABLE, PROOFS / "mutate.py", pathlib.Path(__file__)]
    eqy = (PROOFS / name / f"{name}.eqy").read_text()
    for word in sorted(set(re.findall(r"[\w./-]+\.sv\b", eqy))):
        path = ROOT / word
        if path.exists():
            files.append(path)
    for path in files:
        hasher.update(str(path.relative_to(ROOT)).encode())
        hasher.update(path.read_bytes())
    return hasher.hexdigest()


def verdict_of(log_text):
    """Verdict from the last DONE line of eqy's log."""
    done = re.findall(r"DONE \((\w+), rc=\d+\)", log_text)
    return done[-1] if done else ""


def prove(name, options, versions):
    """Run one proof; return (proved, text)."""
    folder = WORK / name
    folder.mkdir(parents=True, exist_ok=True)
    stamp = folder / "proved"
    if not (PROOFS / name / f"{name}.eqy").exists() or not (PROOFS / name / "mutate.sh").exists():
        return False, f"{name}: {PROOFS.relative_to(ROOT)}/{name} needs {name}.eqy and mutate.sh"

    # Make the mutated copy
    result = subprocess.run(["sh", str(PROOFS / name / "mutate.sh"), str(folder.relative_to(ROOT))],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return False, f"{name}: no mutated copy: {(result.stderr or result.stdout).strip()}"

    # Reuse a passing proof of exactly the same inputs
    key = digest(name, versions)
    if options.reuse and stamp.exists() and stamp.read_text().strip() == key:
        return True, f"{name}: proved (inputs unchanged since the last proof)"
    stamp.unlink(missing_ok=True)

    say(f"prove {name} (log in {(folder / 'eqy.log').relative_to(ROOT)})")
    start = time.monotonic()
    command = ["eqy", "-f", "-j", str(options.jobs), "-d", str((folder / "eqy").relative_to(ROOT)),
               str((PROOFS / name / f"{name}.eqy").relative_to(ROOT))]
    with open(folder / "eqy.log", "w", encoding="utf-8") as log:
        try:
            status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=options.timeout).returncode
        except subprocess.TimeoutExpired:
            return False, f"{name}: undecided, stopped after {options.timeout} s"
    seconds = time.monotonic() - start
    verdict = verdict_of((folder / "eqy.log").read_text(errors="replace"))
    if status == 0 and verdict == "PASS":
        stamp.write_text(key + "\n")
        return True, f"{name}: proved equivalent in {seconds:.0f} s"
    if verdict == "FAIL":
        return False, f"{name}: not equivalent, a partition failed ({seconds:.0f} s)"
    if verdict in ("UNKNOWN", "TIMEOUT"):
        return False, f"{name}: undecided ({verdict.lower()}, {seconds:.0f} s)"
    return False, f"{name}: eqy ended with status {status} and no verdict ({seconds:.0f} s)"


def main():
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent to the design.")
    parser.add_argument("ids", nargs="*", help="mutants to prove, all with a proof folder when empty")
    parser.add_argument("--jobs", type=int, default=2, help="eqy jobs of each proof")
    parser.add_argument("--timeout", type=int, default=3600, help="limit of each proof in seconds")
    parser.add_argument("--reuse", action="store_true",
                        help="accept an earlier passing proof whose inputs are unchanged")
    options = parser.parse_args()

    names = options.ids or proof_ids()
    if not names:
        say("error: no proofs in " + str(PROOFS.relative_to(ROOT)))
        return 1
    versions = tool_versions()
    failed = 0
    for name in names:
        proved, text = prove(name, options, versions)
        say(("" if proved else "error: ") + text)
        failed += not proved
    say(f"equivalence: {len(names) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
