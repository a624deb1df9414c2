#!/usr/bin/env python3
"""Merge the coverage of every test run and report it per RTL file."""

import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys


def read_exclusions(path):
    """Each line holds a file pattern, optionally :LINE or :FIRST-LAST, or cover:NAME, then its reason."""
    rules = []
    waived = {}
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit("coverage: exclusion on line %d has no reason" % number)
        pattern, reason = parts
        if pattern.startswith("cover:"):
            waived[pattern[len("cover:"):]] = reason
            continue
        first, last = 0, 1 << 30
        match = re.fullmatch(r"(.+?):(\d+)(?:-(\d+))?", pattern)
        if match:
            pattern = match.group(1)
            first = int(match.group(2))
            last = int(match.group(3) or match.group(2))
        rules.append((pattern, first, last, reason))
    return rules, waived


def read_plan_points(paths):
    """Names of the labelled cover properties that the test plan lists."""
    names = []
    for path in paths:
        text = pathlib.Path(path).read_text()
        names += re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover\s+property", text, re.MULTILINE)
    return names


def point_name(path, line, comment):
    """A labelled cover property is known by its label, an unlabelled one by its place."""
    if comment and comment != "cover":
        return comment
    return "%s:%d" % (path, line)


def excluded(rules, path, line):
    for pattern, first, last, _ in rules:
        if fnmatch.fnmatch(path, pattern) and first <= line <= last:
            return True
    return False


def read_points(path):
    """Return {(file, line, column, kind, comment): count}, merged over instances."""
    points = {}
    for raw in pathlib.Path(path).read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            sys.exit("coverage: unparsed line in %s: %s" % (path, raw[:80]))
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        key = (fields.get("f", "?"), int(fields.get("l", "0")), fields.get("n", ""), fields.get("t", "?"),
               fields.get("o", ""))
        points[key] = max(points.get(key, 0), int(match.group(2)))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--logs", action="append", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", action="append", default=[])
    parser.add_argument("--merged", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    rules, waived = read_exclusions(args.exclude)
    plan_points = read_plan_points(args.points)
    problems = []

    # Collect one counter file per run
    files = []
    for name in args.names:
        data = pathlib.Path(args.runs) / name / "coverage.dat"
        logs = [pathlib.Path(folder) / (name + ".log") for folder in args.logs]
        log = next((path for path in logs if path.exists()), logs[0])
        closing = log.read_text(errors="replace").strip().splitlines()[-1:] if log.exists() else []
        if not data.exists():
            problems.append("%s wrote no coverage file" % name)
            print("[coverage] %s: no coverage file" % name)
            continue
        if not closing or not re.fullmatch(r"\d+ passed, 0 failed", closing[0]):
            print("[coverage] %s: test did not pass (%s), its coverage still counts" %
                  (name, closing[0] if closing else "no log"))
        files.append(str(data))
    print("[coverage] merging %d of %d runs" % (len(files), len(args.names)), flush=True)
    if not files:
        sys.exit("coverage: nothing to merge")
    subprocess.run(["verilator_coverage", "--write", args.merged] + files, check=True)

    # Sum line and branch points per RTL file
    table = {}
    covers = {}
    skipped = 0
    for (path, line, _, kind, comment), count in read_points(args.merged).items():
        if kind == "user":
            name = point_name(path, line, comment)
            where, hits = covers.get(name, ("%s:%d" % (path, line), 0))
            covers[name] = (where, hits + count)
            continue
        if not path.startswith("rtl/"):
            continue
        if excluded(rules, path, line):
            skipped += 1
            continue
        if kind not in ("line", "branch"):
            continue
        row = table.setdefault(path, {"line": [0, 0], "branch": [0, 0]})
        row[kind][1] += 1
        row[kind][0] += count > 0

    print()
    print("%-44s %15s %8s %15s %8s" % ("RTL file", "lines", "%", "branches", "%"))
    totals = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(table):
        row = table[path]
        for kind in totals:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        print("%-44s %7d/%-7d %7.1f %7d/%-7d %7.1f" % (
            path, row["line"][0], row["line"][1], percent(*row["line"]),
            row["branch"][0], row["branch"][1], percent(*row["branch"])))
    line_total = percent(*totals["line"])
    branch_total = percent(*totals["branch"])
    print("%-44s %7d/%-7d %7.1f %7d/%-7d %7.1f" % (
        "total", totals["line"][0], totals["line"][1], line_total,
        totals["branch"][0], totals["branch"][1], branch_total))
    print()

    # Name the least covered files
    ranked = sorted(table, key=lambda p: min(percent(*table[p]["line"]), percent(*table[p]["branch"])))
    for path in ranked[:5]:
        print("[coverage] least covered: %s (lines %.1f%%, branches %.1f%%)" % (
            path, percent(*table[path]["line"]), percent(*table[path]["branch"])))
    print("[coverage] %d points excluded by %d rules" % (skipped, len(rules)))

    # List every cover point, and fail on a miss that has no written reason
    print()
    print("%-34s %-40s %12s" % ("Cover point", "Source", "hits"))
    misses = []
    for name in sorted(set(covers) | set(plan_points)):
        where, hits = covers.get(name, ("not built", None))
        note = ""
        if hits is None:
            note = "  NOT MEASURED"
            misses.append("cover point %s was not measured" % name)
        elif hits == 0 and name in waived:
            note = "  excluded: " + waived[name]
        elif hits == 0:
            note = "  NOT HIT"
            misses.append("cover point %s was not hit" % name)
        print("%-34s %-40s %12s%s" % (name, where, "-" if hits is None else hits, note))
    hit = sum(1 for where, hits in covers.values() if hits)
    print()
    print("[coverage] cover points hit: %d of %d (%d in the bound test plan set)" % (
        hit, len(set(covers) | set(plan_points)), len(plan_points)))
    for name in sorted(waived):
        if name not in covers and name not in plan_points:
            misses.append("exclusion names cover point %s, which does not exist" % name)

    passed = failed = 0
    for kind, value in (("line", line_total), ("branch", branch_total)):
        if value >= args.minimum:
            passed += 1
        else:
            failed += 1
            print("[coverage] total %s coverage %.1f%% is below %.0f%%" % (kind, value, args.minimum))
    if plan_points:
        passed += 1
    else:
        failed += 1
        print("[coverage] no test plan cover points found in %s" % ", ".join(args.points))
    for miss in misses:
        failed += 1
        print("[coverage] %s" % miss)
    for problem in problems:
        failed += 1
        print("[coverage] %s" % problem)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
