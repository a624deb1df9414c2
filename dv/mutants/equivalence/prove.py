#!/usr/bin/env python3
"""Prove a planted test bug equivalent to the committed RTL with eqy or SymbiYosys."""
import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
PROVER_RTL = ROOT / "formal/prover_rtl.py"

# A killed row of the same file, which the same miter must tell apart
# The only killed row of the passage channel (M13) inverts the asynchronous reset, which the
# prover refuses to read, so a fault that opens the channel already stopped stands in for it.
CONTROLS = {
    "M14": "M03",
    "M17": {
        "id": "M17-control",
        "file": "rtl/passage/qf_passage_chan.sv",
        "line": "216",
        "old": "stopped_q <= 1'b0;",
        "new": "stopped_q <= 1'b1;",
    },
    # The killed row of the filter (M28) changes saturation, which a bounded search reaches only
    # through the multipliers and did not finish, so an inverted output valid stands in.
    "M32": "M33",
    "M42": "M21",
    "M18": {
        "id": "M18-control",
        "file": "rtl/frontend/qf_fe_fir.sv",
        "line": "336",
        "old": "out_valid_q <= scaled_q;",
        "new": "out_valid_q <= !scaled_q;",
    },
}


def load_row(ident):
    lines = [l for l in (ROOT / "dv/mutants/mutants.tsv").read_text().splitlines() if not l.startswith("#")]
    keys = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(keys, line.split("\t")))
        if row["id"] == ident:
            return row
    sys.exit(f"equivalence: no row {ident}")


def plant(row, work):
    # Plant the fault in a copy of its file, at the nearest line with the recorded text
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        sys.exit(f"equivalence: {row['id']} line gone")
    index = min(matches, key=lambda i: abs(i - int(row["line"]) + 1))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    planted = work / "planted" / row["id"] / row["file"]
    planted.parent.mkdir(parents=True)
    planted.write_text("".join(lines))
    print(f"equivalence: {row['id']} planted at {row['file']}:{index + 1}", flush=True)
    return planted


def prove_eqy(ident, row, work):
    plant(row, work)
    mutant_root = work / "planted" / ident

    # Fill in the paths and run the proof
    job = (HERE / f"{ident}.eqy").read_text().replace("@ROOT@", str(ROOT)).replace("@MUTANT@", str(mutant_root))
    (work / f"{ident}.eqy").write_text(job)
    result = subprocess.run(["eqy", "-f", f"{ident}.eqy", "-j", "4"], cwd=work, capture_output=True, text=True)
    verdict = [l for l in result.stdout.splitlines() if "DONE" in l or "equivalent" in l]
    print("\n".join(verdict[-2:]))
    proved = result.returncode == 0 and any("Successfully proved designs equivalent" in l for l in verdict)
    print(f"equivalence: {1 if proved else 0} passed, {0 if proved else 1} failed")
    return 0 if proved else 1


def strip(sources, out):
    # The prover takes immediate assertions only, so read copies without the concurrent ones
    result = subprocess.run([sys.executable, str(PROVER_RTL), "--out", str(out)] + [str(s) for s in sources],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"equivalence: stripping assertions failed\n{result.stdout}{result.stderr}")


def copy_planted(row, work, out):
    # Strip the planted copy and rename its module, so that both copies can sit in one miter
    planted = plant(row, work)
    strip([planted], out)
    target = out / planted.name
    module = pathlib.Path(row["file"]).stem
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", target.read_text(), flags=re.M)
    if count != 1:
        sys.exit(f"equivalence: module {module} not found once in {row['file']}")
    target.write_text(text)


def run_sby(job, work, task):
    directory = work / f"sby_{task}"
    result = subprocess.run(["sby", "-f", "-d", str(directory), str(job), task], cwd=work,
                            capture_output=True, text=True)
    log = result.stdout.splitlines()
    status_file = directory / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    shown = [l for l in log if re.search(r"summary:|DONE|Assert failed|failed assertion|BMC failed|reached", l)]
    for line in shown[-8:]:
        print(f"  {line.split('] ', 1)[-1] if '] ' in line else line}", flush=True)
    if status == "ERROR":
        print("\n".join(log[-15:]))
    failed = sorted({m.group(1) for l in log for m in [re.search(r"Assert failed in \S+: (\S+)", l)] if m})
    return status, failed


def prove_sby(ident, row, work):
    template = (HERE / f"{ident}.sby").read_text()
    control = CONTROLS[ident]
    control = load_row(control) if isinstance(control, str) else control
    if control["file"] != row["file"]:
        sys.exit(f"equivalence: control {control['id']} is not in {row['file']}")

    # Prepare the committed files, the planted copy and the control copy
    names = sorted(set(re.findall(r"@ORIGINAL@/(\S+\.sv)", template)))
    sources = []
    for name in names:
        found = sorted((ROOT / "rtl").rglob(name))
        if len(found) != 1:
            sys.exit(f"equivalence: {name} found {len(found)} times under rtl")
        sources.append(found[0])
    strip(sources, work / "rtl_original")
    copy_planted(row, work, work / "rtl_mutant")
    copy_planted(control, work, work / "rtl_control")

    job = work / f"{ident}.sby"
    job.write_text(template.replace("@ORIGINAL@", str(work / "rtl_original")).replace("@MUTANT@", str(work / "rtl_mutant"))
                   .replace("@CONTROL@", str(work / "rtl_control")).replace("@HERE@", str(HERE)))
    passed = failed = 0

    # Prove the planted row equal from reset by induction
    print(f"equivalence: {ident} full proof by k-induction", flush=True)
    status, _ = run_sby(job, work, "proof")
    if status == "PASS":
        print(f"equivalence: {ident} proved equivalent from reset", flush=True)
        passed += 1
    else:
        print(f"equivalence: {ident} not proved ({status})", flush=True)
        failed += 1

        # Tell a real difference from a weak invariant by a search on the outputs alone
        print(f"equivalence: {ident} bounded search for an output difference", flush=True)
        status, asserts = run_sby(job, work, "search")
        if status == "FAIL" and "a_outputs" in asserts:
            print(f"equivalence: {ident} differs at the outputs, trace in {work / 'sby_search'}", flush=True)
        elif status == "PASS":
            print(f"equivalence: {ident} no output difference within the bound, which proves nothing", flush=True)
        else:
            print(f"equivalence: {ident} search ended {status}", flush=True)

    # A proof that starts in the first cycle after reset needs the reset step proved as well
    if re.search(r"^reset$", template, re.M):
        print(f"equivalence: {ident} reset step", flush=True)
        status, _ = run_sby(job, work, "reset")
        if status == "PASS":
            print(f"equivalence: {ident} reset step proved", flush=True)
            passed += 1
        else:
            print(f"equivalence: {ident} reset step not proved ({status})", flush=True)
            failed += 1

    # The same miter must catch a row that a test kills
    print(f"equivalence: control {control['id']} must differ at the outputs", flush=True)
    status, asserts = run_sby(job, work, "control")
    if status == "FAIL" and "a_outputs" in asserts:
        print(f"equivalence: control {control['id']} caught", flush=True)
        passed += 1
    else:
        print(f"equivalence: control {control['id']} missed ({status})", flush=True)
        failed += 1

    print(f"equivalence: {passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("--work", help="an empty folder to work in, made in the temporary folder if not given")
    args = parser.parse_args()
    ident = args.ident
    if args.work:
        work = pathlib.Path(args.work)
        work.mkdir(parents=True, exist_ok=True)
    else:
        work = pathlib.Path(tempfile.mkdtemp(prefix=f"qf_eq_{ident}_"))
    print(f"equivalence: {ident} work folder {work}", flush=True)

    try:
        row = load_row(ident)
        if (HERE / f"{ident}.sby").exists():
            status = prove_sby(ident, row, work)
        else:
            status = prove_eqy(ident, row, work)
    except SystemExit as stop:
        if isinstance(stop.code, str):
            print(stop.code, flush=True)
        status = 1 if not isinstance(stop.code, int) or stop.code == 0 else stop.code

    # Remove the folder of a passing proof, which can hold most of a gigabyte, and keep a failed one
    if status == 0:
        shutil.rmtree(work)
        print(f"equivalence: {ident} work folder removed", flush=True)
    else:
        print(f"equivalence: {ident} work folder kept in {work}", flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
