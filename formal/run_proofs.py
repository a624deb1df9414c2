#!/usr/bin/env python3
"""Run each proof task and count the results."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dv/common"))
from sessions import stop_session  # noqa: E402

OUTPUT_LOCK = threading.Lock()


def say(line):
    # Write each line in one call under a lock, because print() writes the text and its newline
    # separately and the lines of parallel tasks would otherwise cut into each other
    with OUTPUT_LOCK:
        sys.stdout.write(line + "\n")
        sys.stdout.flush()


def section_lines(sby_path, name):
    """Yield the stripped lines of one section of a .sby file, without blanks and comments."""
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped[1:-1]
        elif section == name and stripped and not stripped.startswith("#"):
            yield stripped


def read_tasks(sby_path):
    """Return the task names of one .sby file, or [None] when it has no tasks."""
    return [line.split()[0] for line in section_lines(sby_path, "tasks")] or [None]


def task_options(sby_path, task):
    """Collect mode and depth lines that apply to one task."""
    options = {}
    for line in section_lines(sby_path, "options"):
        if ":" in line.split()[0]:
            name, rest = line.split(":", 1)
            if name.strip() != task:
                continue
            line = rest.strip()
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    return options


def describe(options, engines, task):
    mode = options.get("mode", "?")
    depth = options.get("depth", "20")
    if mode == "prove" and task == "fault":
        return "planted fault, must fail"
    if mode == "prove" and "pdr" in engines:
        return "full proof by PDR"
    if mode == "prove":
        return "full proof by k-induction, depth %s" % depth
    if mode == "bmc":
        return "bounded proof, depth %s" % depth
    if mode == "cover":
        return "cover, depth %s" % depth
    return mode


def engine_line(sby_path):
    return next(section_lines(sby_path, "engines"), "?")


def run_task(build, sby_path, task, timeout):
    """Run one proof task and return its label, verdict and status line."""
    name = sby_path.stem
    label = name if task is None else "%s_%s" % (name, task)
    work = build / label
    command = ["sby", "-f", "-d", str(work), sby_path.name]
    if task is not None:
        command.append(task)
    what = describe(task_options(sby_path, task), engine_line(sby_path), task)
    say("[formal] %s: running, %s" % (label, what))
    start = time.time()

    # Clear the last run, so that a stale status is never read as this run's verdict
    shutil.rmtree(work, ignore_errors=True)
    log_path = build / (label + ".log")
    log_path.parent.mkdir(parents=True, exist_ok=True)
    timed_out = False
    with open(log_path, "w") as log:
        try:
            process = subprocess.Popen(command, cwd=sby_path.parent, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            return label, False, "could not run (%s), %s" % (error, what)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Stop the solvers with the proof, so that none keeps running after the step
            timed_out = True
            stop_session(process.pid)
            process.wait()

    status_file = work / "status"
    if timed_out:
        status = "TIMEOUT"
    elif status_file.exists() and status_file.read_text().split():
        status = status_file.read_text().split()[0]
    else:
        status = "NO STATUS (exit %d)" % process.returncode
    seconds = time.time() - start

    # A planted fault must break the proof, with a trace either from reset or from induction
    if task == "fault":
        ok = status in ("FAIL", "UNKNOWN") and any(work.glob("engine_*/trace*.vcd"))
        status = "%s, fault caught" % status if ok else "%s, fault missed" % status
    else:
        ok = status == "PASS"
    return label, ok, "%s after %.0f s, %s, log %s" % (status, seconds, what, os.path.relpath(log_path))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("proofs", nargs="+")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    tasks = []
    passed = failed = 0

    # List the tasks, counting a proof file that cannot be read as failed
    for proof in args.proofs:
        sby_path = pathlib.Path(proof).resolve()
        try:
            tasks += [(sby_path, task) for task in read_tasks(sby_path)]
        except OSError as error:
            failed += 1
            say("[formal] %s: could not read (%s)" % (sby_path.stem, error))

    # Run the tasks side by side, because each has its own work folder
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_task, build, sby_path, task, args.timeout):
                   sby_path.stem if task is None else "%s_%s" % (sby_path.stem, task) for sby_path, task in tasks}
        for future in concurrent.futures.as_completed(futures):
            label = futures[future]
            try:
                label, ok, line = future.result()
            except Exception as error:
                ok, line = False, "crashed (%s: %s)" % (type(error).__name__, error)
            if ok:
                passed += 1
            else:
                failed += 1
            say("[formal] %s: %s" % (label, line))
    say("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
