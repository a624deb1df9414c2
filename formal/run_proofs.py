#!/usr/bin/env python3
"""Run each proof task and count the results."""

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time


def read_tasks(sby_path):
    """Return the task names of one .sby file, or [None] when it has no tasks."""
    tasks = []
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped[1:-1]
            continue
        if section == "tasks" and stripped and not stripped.startswith("#"):
            tasks.append(stripped.split()[0])
    return tasks or [None]


def task_options(sby_path, task):
    """Collect mode and depth lines that apply to one task."""
    options = {}
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped[1:-1]
            continue
        if section != "options" or not stripped:
            continue
        if ":" in stripped.split()[0]:
            name, rest = stripped.split(":", 1)
            if name.strip() != task:
                continue
            stripped = rest.strip()
        key, _, value = stripped.partition(" ")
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
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped[1:-1]
            continue
        if section == "engines" and stripped and not stripped.startswith("#"):
            return stripped
    return "?"


def run_task(build, sby_path, task, timeout):
    """Run one proof task and return its label, verdict, status line and seconds."""
    name = sby_path.stem
    label = name if task is None else "%s_%s" % (name, task)
    work = build / label
    command = ["sby", "-f", "-d", str(work), sby_path.name]
    if task is not None:
        command.append(task)
    what = describe(task_options(sby_path, task), engine_line(sby_path), task)
    print("[formal] %s: running, %s" % (label, what), flush=True)
    start = time.time()
    log_path = build / (label + ".log")
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        try:
            subprocess.run(command, cwd=sby_path.parent, stdout=log, stderr=subprocess.STDOUT,
                           timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            pass
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "TIMEOUT"
    seconds = time.time() - start
    # A planted fault must break the proof, with a trace either from reset or from induction
    if task == "fault":
        ok = status in ("FAIL", "UNKNOWN") and any(work.glob("engine_*/trace*.vcd"))
        status = "%s, fault caught" % status if ok else "%s, fault missed" % status
    else:
        ok = status == "PASS"
    return label, ok, "%s after %.0f s, %s" % (status, seconds, what)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("proofs", nargs="+")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    tasks = []
    for proof in args.proofs:
        sby_path = pathlib.Path(proof).resolve()
        tasks += [(sby_path, task) for task in read_tasks(sby_path)]

    # Run the tasks side by side, because each has its own work folder
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, build, sby_path, task, args.timeout) for sby_path, task in tasks]
        for future in concurrent.futures.as_completed(futures):
            label, ok, line = future.result()
            if ok:
                passed += 1
            else:
                failed += 1
            print("[formal] %s: %s" % (label, line), flush=True)
    print("%d passed, %d failed" % (passed, failed), flush=True)
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
