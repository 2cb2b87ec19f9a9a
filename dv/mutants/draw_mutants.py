#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"(?:\b|_)(if|case|state|valid|ready|pending|first|epoch|count|full|empty|done|busy|"
    r"halted|drop|claim|push|pop|enable|last|owner|abort|commit)\w*")

# Tests that each unit's mutants run against
UNIT_TESTS = {
    "ingress": "ingress_model,ingress_flow,ingress_b_enable",
    "chan": "chan_flow,chan_dc,chan_same,chan_pair,chan_jitter",
    "ddc": "ddc_tones,ddc_isolation,ddc_first,ddc_antenna,ddc_budget_combined",
    "acqbuf": "search_agc,acqbuf_lanes,acqbuf_restart,acqbuf_present",
    "fft": "fft_sqnr,fft_detect,fft_sched,fft_combined,fft_combined_absent,fft_combined_dead,fft_aided,"
           "fft_sched_aided",
    "tsrch": "tsrch_unit,tsrch_lanes_full,tsrch_lanes_shift,tsrch_lanes_drop,tsrch_lanes_dead",
    "trk": "trk_unit,trk_combine,trk_combine_switch,trk_combine_antiphase,trk_combine_absent,"
           "trk_combine_dead",
    "fsync": "fsync_sync,fsync_frame,fsync_share",
    "vit": "vit_decode,vit_control",
    "ctx": "ctx_random,ctx_collisions,ctx_fixed_counts,ctx_antenna,ctx_aided",
    "dma": "dma_basic,dma_stall,dma_switch,dma_error,dma_fields",
    "regs": "regs_map,regs_lock,regs_irq,regs_timebase,regs_antenna_b,regs_node,regs_node_load",
    "node": "node_arbiter,node_order,node_aging,node_random",
}

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|logic|"
                  r"typedef|function|endfunction|begin|end\b|end else|default|\)|\.|wr_|assert|else)")


def changed_lines(revision):
    """Line numbers of each RTL file that were added or changed since a revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            added = text.split("+", 1)[1].split(" ", 1)[0]
            start, _, count = added.partition(",")
            count = int(count) if count else 1
            changed.setdefault(path, set()).update(range(int(start), int(start) + count))
    return changed


def candidate_lines(units, changed=None, drawn=frozenset()):
    """Every line of unit RTL that one fixed operator can change."""
    lines = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            name = path.name
            if name.endswith(("_checker.sv", "_bind.sv", "_props.sv")) or "pkg" in name or \
                    "_rom" in name or "_table" in name:
                continue
            relative = str(path.relative_to(ROOT))
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.match(text) or "rst_n" in text:
                    continue
                if changed is not None and number not in changed.get(relative, ()):
                    continue
                if (relative, text.strip()) in drawn:
                    continue
                if operator_for(text) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                lines.append((str(path.relative_to(ROOT)), number, text, kind))
    return lines


ASSIGNMENT = re.compile(r"^\s*(?:[\w']+\s*:\s*)?[A-Za-z_][\w.\[\]:+\-' ]*<=")


def operator_for(text):
    """The first operator of the fixed list that applies to the line's expression."""
    code = text.split("//")[0]
    body = code.split("<=", 1)[1] if ASSIGNMENT.match(code) else code
    for old, new in OPERATORS:
        if old == "<=" and body is not code:
            continue
        if old in body:
            return old, new
    return None


def mutate(text, old, new):
    code = text.split("//")[0]
    if ASSIGNMENT.match(code) and old != "<=":
        head, body = code.split("<=", 1)
        return head + "<=" + body.replace(old, new, 1)
    return code.replace(old, new, 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--seed", default="wallowa-mutants")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    # Skip the lines that earlier draws took, wherever they moved
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    drawn = {(row.split("\t")[1], row.split("\t")[4].strip()) for row in existing[1:]}
    changed = changed_lines(args.changed_since) if args.changed_since else None
    lines = candidate_lines(args.units, changed, drawn)
    print(f"{len(lines)} candidate lines in {len(args.units)} units")
    control = [line for line in lines if line[3] == "control"]
    data = [line for line in lines if line[3] == "data"]

    # Draw each half once with shuf from a fixed random source
    def draw(pool, count):
        listing = "\n".join(f"{index}" for index in range(len(pool))) + "\n"
        source = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed})"],
                                input=listing, capture_output=True, text=True, check=True)
        return [pool[int(index)] for index in source.stdout.split()]

    picked = draw(control, args.count // 2) + draw(data, args.count - args.count // 2)
    # Number new rows after the highest id ever drawn, so a removed row's id is not reused
    first_id = max([int(row.split("\t")[0][1:]) for row in existing[1:]] + [len(existing) - 1]) + 1
    rows = [] if existing else ["id\tfile\tline\tclass\told\tnew\ttest"]
    for offset, (path, number, text, kind) in enumerate(picked):
        old, new = operator_for(text)
        mutated = mutate(text, old, new)
        unit = pathlib.Path(path).parent.name.removeprefix("wr_")
        rows.append("\t".join([f"M{first_id + offset:02d}", path, str(number), kind,
                               text.strip(), mutated.strip(), UNIT_TESTS[unit]]))
        print(f"M{first_id + offset:02d} {path}:{number} ({kind}) {old} -> {new}")
    with table.open("a") as handle:
        handle.write("\n".join(rows) + "\n")
    print(f"table {table} now has {len(existing) + len(rows) - (0 if existing else 1)} mutants")
    return 0


if __name__ == "__main__":
    sys.exit(main())
