#!/usr/bin/env python3
"""Write the mutated copy of one row of the mutant table.

Usage: mutate.py ID FOLDER
"""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from run_mutants import ROOT, read_table  # noqa: E402


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    name, folder = sys.argv[1], pathlib.Path(sys.argv[2])
    rows = [row for row in read_table(ROOT / "dv/mutants/mutants.tsv") if row["id"] == name]
    if not rows:
        sys.exit(f"error: no row {name} in the mutant table")
    row = rows[0]

    # Replace the line only where it still reads the old text
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = row["line"]
    if number > len(lines) or lines[number - 1].strip() != row["old"].strip():
        sys.exit(f"error: {row['file']}:{number} no longer reads the old text of {name}")
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"].strip() + "\n"

    folder.mkdir(parents=True, exist_ok=True)
    target = folder / pathlib.Path(row["file"]).name
    target.write_text("".join(lines))
    print(f"{name}: {row['file']}:{number} mutated into {target}")


if __name__ == "__main__":
    main()
