#!/usr/bin/env python3
"""Draw RTL lines with shuf and pick each one's fault from a fixed operator list.

New rows are appended to the mutant table; rows already in it are kept as they are.
"""
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|enable|hold|lock|open|active|start|done|last|busy|pending|full|empty|grant|count)\w*|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|logic\s+[^=]*;|assert|a_|c_|`|\$)")


def candidate_lines(units):
    rows = []
    for unit, folder, _ in units:
        for path in sorted(pathlib.Path(folder).glob("*.sv")):
            text = path.read_text().splitlines()
            # Constant tables written by a generator are not hand-written logic
            if any("enerated" in line for line in text[:4]):
                continue
            in_assert = False
            for number, line in enumerate(text, start=1):
                stripped = line.strip()
                if "assert property" in stripped or stripped.startswith("a_"):
                    in_assert = True
                if in_assert:
                    if stripped.endswith(";"):
                        in_assert = False
                    continue
                if not stripped or SKIP.match(line):
                    continue
                if any(old in line for old, _ in OPERATORS):
                    kind = "control" if CONTROL.search(line) else "data"
                    rows.append((unit, str(path), number, kind, line))
    return rows


def added_lines(revision):
    # Lines that the working tree adds over a revision, as (path, line number)
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], capture_output=True, text=True,
                          check=True).stdout
    added = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            span = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, length = int(span.group(1)), int(span.group(2) or 1)
            added.update((path, n) for n in range(first, first + length))
    return added


def pick_operator(line):
    for old, new in OPERATORS:
        if old in line:
            return old, new
    return None


def shuffled(items, seed):
    # Draw with shuf on a seeded random source, so the draw can be repeated
    source = hashlib.sha256(str(seed).encode()).digest() * 4096
    source_path = pathlib.Path("/tmp") / f"qf_mutant_seed_{seed}"
    source_path.write_bytes(source)
    keys = "\n".join(str(i) for i in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source_path}"], input=keys,
                            capture_output=True, text=True, check=True)
    return [items[int(k)] for k in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--since", help="draw only from lines added since this revision")
    parser.add_argument("--file", action="append", help="draw only from this file, may be repeated")
    parser.add_argument("units", nargs="+", help="unit=folder=test,test")
    args = parser.parse_args()

    units = [tuple(u.split("=", 2)) for u in args.units]
    tests = {unit: test_list for unit, _, test_list in units}
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    notice = "# Deliberate test bugs. Each row is a one-line fault that is planted in a copy of the RTL, never in the product."
    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    rows_present = [r for r in existing if r and not r.startswith("#")][1:]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows_present}

    rows = [r for r in candidate_lines(units) if (r[1], str(r[2])) not in taken]
    if args.since:
        added = added_lines(args.since)
        rows = [r for r in rows if (r[1], r[2]) in added]
    if args.file:
        rows = [r for r in rows if r[1] in args.file]
    print(f"{len(rows)} candidate lines", file=sys.stderr)
    control = shuffled([r for r in rows if r[3] == "control"], args.seed)
    data = shuffled([r for r in rows if r[3] == "data"], args.seed + 1)
    half = args.count // 2
    chosen = control[:half] + data[:args.count - half]
    print(f"drew {len(chosen)} lines: {min(half, len(control))} control, {len(chosen) - min(half, len(control))} data",
          file=sys.stderr)

    out = existing if existing else [notice, header]
    next_id = max([int(r.split("\t")[0][1:]) for r in rows_present] + [0]) + 1
    for unit, path, number, kind, line in chosen:
        old, new = pick_operator(line)
        old_text = line.strip()
        new_text = old_text.replace(old, new, 1)
        out.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind, old_text, new_text, tests[unit]]))
        next_id += 1
    table.write_text("\n".join(out) + "\n")
    print(f"table {table}: {len(out) - 1} rows", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
