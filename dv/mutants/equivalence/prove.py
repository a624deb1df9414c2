#!/usr/bin/env python3
"""Prove a planted test bug equivalent to the committed RTL with eqy."""
import pathlib
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def load_row(ident):
    lines = [l for l in (ROOT / "dv/mutants/mutants.tsv").read_text().splitlines() if not l.startswith("#")]
    keys = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(keys, line.split("\t")))
        if row["id"] == ident:
            return row
    sys.exit(f"equivalence: no row {ident}")


def main():
    ident = sys.argv[1]
    row = load_row(ident)
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"qf_eq_{ident}_"))

    # Plant the fault in a copy of its file, at the nearest line with the recorded text
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        sys.exit(f"equivalence: {ident} line gone")
    index = min(matches, key=lambda i: abs(i - int(row["line"]) + 1))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    mutant = work / "mutant" / row["file"]
    mutant.parent.mkdir(parents=True)
    mutant.write_text("".join(lines))
    print(f"equivalence: {ident} planted at {row['file']}:{index + 1}", flush=True)

    # Fill in the paths and run the proof
    job = (HERE / f"{ident}.eqy").read_text().replace("@ROOT@", str(ROOT)).replace("@MUTANT@", str(work / "mutant"))
    (work / f"{ident}.eqy").write_text(job)
    result = subprocess.run(["eqy", "-f", f"{ident}.eqy", "-j", "4"], cwd=work, capture_output=True, text=True)
    verdict = [l for l in result.stdout.splitlines() if "DONE" in l or "equivalent" in l]
    print("\n".join(verdict[-2:]))
    proved = result.returncode == 0 and any("Successfully proved designs equivalent" in l for l in verdict)
    print(f"equivalence: {1 if proved else 0} passed, {0 if proved else 1} failed")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
