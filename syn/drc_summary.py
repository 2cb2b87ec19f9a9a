#!/usr/bin/env python3
"""DRC violations by rule"""

import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter
from pathlib import Path


def count_items(database, descriptions, lowest_ratio):
    counts = Counter()
    for _, element in ElementTree.iterparse(database):
        if element.tag == "category" and element.find("description") is not None:
            descriptions[element.findtext("name", default="?").strip("'")] = element.findtext("description")
        elif element.tag == "item":
            category = element.findtext("category", default="?").strip("'")
            counts[category] += 1

            # Keep the lowest figure of a density finding
            for value in element.iter("value"):
                match = re.search(r"ratio_percent\s*:\s*([0-9.]+)", value.text or "")
                if match:
                    lowest = lowest_ratio.get(category, 100.0)
                    lowest_ratio[category] = min(lowest, float(match.group(1)))
            element.clear()
    return counts


def main():
    run_dir = Path(sys.argv[1])
    databases = sorted(run_dir.glob("*.lyrdb"))

    # Refuse a run that left no results
    if not databases:
        print(f"error: no DRC results in {run_dir}")
        return 1

    counts = Counter()
    descriptions = {}
    lowest_ratio = {}
    for database in databases:
        print(f"read {database}")
        counts.update(count_items(database, descriptions, lowest_ratio))

    # List the rules that fired
    for rule, count in sorted(counts.items()):
        found = f" (lowest {lowest_ratio[rule]:.2f} %)" if rule in lowest_ratio else ""
        print(f"{rule:24s} {count:8d}  {descriptions.get(rule, '')}{found}")
    print(f"DRC violations: {sum(counts.values())} in {len(counts)} rules")
    return 1 if counts else 0


if __name__ == "__main__":
    sys.exit(main())
