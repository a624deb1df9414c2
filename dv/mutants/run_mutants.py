#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run the test that should catch it."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "common"))
from sessions import stop_session  # noqa: E402

COPIED = ["Makefile", "rtl", "dv", "tools", "sw", "doc", "syn", "formal"]


def load_rows(table):
    lines = [l for l in pathlib.Path(table).read_text().splitlines() if not l.startswith("#")]
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_waivers(path):
    waivers = {}
    if pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                waivers[ident] = reason
    return waivers


def load_known(path):
    # Survivors still under analysis are named in the known-issues list
    if not pathlib.Path(path).exists():
        return set()
    return set(re.findall(r"``(M\d+)``", pathlib.Path(path).read_text()))


def proved(row, root, timeout):
    """Run the row's equivalence proof, if it has one, and return its outcome, output and work folder."""
    proofs = list((root / "dv/mutants/equivalence").glob(f"{row['id']}.*"))
    if not proofs:
        return None
    work = tempfile.mkdtemp(prefix=f"qf_eq_{row['id']}_")
    command = [sys.executable, "dv/mutants/equivalence/prove.py", row["id"], "--work", work]
    process = subprocess.Popen(command, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        stop_session(process.pid)
        output, _ = process.communicate()
        return "wall-clock time-out", output, work
    return ("proved equivalent" if process.returncode == 0 else "proof failed"), output, work


def listed_failures(path):
    # A test that fails on the committed tree cannot show a kill
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
    from report_tests import known_failures
    return known_failures(pathlib.Path(path))


def run_make(work, target, timeout):
    """Run one make target in the copy and return its status, output tail and processor seconds."""
    # End each test at its first failed check, which is all a kill needs
    environment = dict(os.environ, QF_STOP_ON_FAIL="1")
    with tempfile.TemporaryFile(mode="w+") as output:
        process = subprocess.Popen(["make", "-C", str(work), "BUILD=build", "JOBS=2", target], stdout=output,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True, env=environment)
        # Stop the whole session at the time-out, so that no simulator is left running
        deadline = time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                stop_session(process.pid)
                os.wait4(process.pid, 0)
                raise subprocess.TimeoutExpired(target, timeout)
            time.sleep(0.2)
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        return process.returncode, output.read()[-600:], usage.ru_utime + usage.ru_stime


def run_one(row, root, timeout, listed=frozenset(), every=False):
    # Rows with an equivalence proof are settled by the proof, not by a test. The proof removes its
    # own folder when it passes, and a failed or unfinished one is kept for the reader.
    proof = proved(row, root, timeout)
    if proof is not None:
        outcome, output, work = proof
        if outcome == "proved equivalent":
            return row, outcome, "", None
        lines = output.splitlines()[-12:]
        if not any(f"kept in {work}" in line for line in lines):
            lines.append(f"proof work folder kept in {work}")
        return row, outcome, "\n".join(lines), None
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"qf_{row['id']}_"))
    try:
        # Take the committed tree where there is one, so that edits in progress stay out
        if (root / ".git").exists():
            archive = subprocess.run(["git", "-C", str(root), "archive", "HEAD"] + COPIED,
                                     capture_output=True, check=True)
            subprocess.run(["tar", "-x", "-C", str(work)], input=archive.stdout, check=True)
        else:
            for item in COPIED:
                source = root / item
                if source.is_dir():
                    shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build*"))
                elif source.exists():
                    shutil.copy2(source, work / item)

        # Apply the fault to the copy only
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        # Follow the line if edits above it moved it, taking the nearest copy of its text
        recorded = int(row["line"]) - 1
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if not matches:
            return row, "line gone", "", None
        index = min(matches, key=lambda i: abs(i - recorded))
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))

        # Try the tests in the table's order until one fails. Each is built before it runs, so that
        # a build error is never taken for a kill.
        tests = [t for t in row["test"].split(",") if t not in listed]
        if not tests:
            return row, "survived", "every test of the row is a listed failure", None
        outcome, tail, tried, seconds = "survived", "", [], 0.0
        for test_name in tests:
            build_target = "build-top" if test_name.startswith("top-") else f"build-{test_name}"
            status, build_tail, build_seconds = run_make(work, build_target, timeout)
            if status != 0:
                return row, "no build", build_tail, None
            status, test_tail, test_seconds = run_make(work, test_name, timeout)
            seconds += build_seconds + test_seconds
            verdict = "kill" if status != 0 else "pass"
            tried.append(f"{test_name} {verdict} (build {build_seconds:.0f} s, run {test_seconds:.0f} s)")
            if status != 0 and outcome == "survived":
                outcome, tail = f"killed by {test_name}", test_tail
                if not every:
                    break
        return row, outcome, "\n".join(tried) if every else tail, seconds
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out", "", None
    finally:
        shutil.rmtree(work, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--units", default="", help="comma-separated units whose share runs")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--every-test", action="store_true",
                        help="run every test of each row and print its verdict and processor time")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    rows = load_rows(args.table)
    if args.units:
        wanted = set(args.units.split(","))
        rows = [r for r in rows if r["unit"] in wanted]
    waivers = load_waivers(args.waivers)
    known = load_known(args.known)
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most two are allowed")
        return 1
    print(f"mutants: running {len(rows)} rows, {args.jobs} at a time", flush=True)

    killed, failed, known_open = 0, 0, 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        listed = listed_failures(args.known)
        futures = [pool.submit(run_one, row, root, args.timeout, listed, args.every_test) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, tail, seconds = future.result()
            note = ""
            if outcome.startswith("killed") or outcome == "proved equivalent":
                killed += 1
            elif outcome == "survived" and row["id"] in waivers:
                killed += 1
                note = f" (waived: {waivers[row['id']]})"
            elif outcome == "survived" and row["id"] in known:
                known_open += 1
                note = " (open, listed in the known issues)"
            else:
                failed += 1
            spent = f", {seconds:.0f} s processor time" if seconds is not None else ""
            print(f"  {row['id']} {row['file']}:{row['line']} {outcome}{note}{spent}", flush=True)
            shown = outcome in ("no build", "line gone", "proof failed", "wall-clock time-out")
            if shown and tail or args.every_test:
                print("    " + tail.replace("\n", "\n    "))
    print(f"mutants open and listed as known issues: {known_open}")
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 and rows else 1


if __name__ == "__main__":
    sys.exit(main())
