#!/usr/bin/env python3
"""Target totals over parts"""

import math
import re
import sys
from pathlib import Path

STAMP_RMS_NS = 25.0
NOISE_FREE_TICKS = 1.0
LOSS_PB = 1e-2
LOSS_BITS = 50000
ACQUISITION_SHARE = 0.95
CENTRE_RMS_SHARE = 0.005
SLIP_STEPS = 100


def sum_lines(logs, target, parts, tag):
    """Return the key=value fields of each part's sum line, and the parts without one."""
    rows = []
    missing = []
    for part in range(parts):
        log = logs / f"top-targets_{target}.{part}.log"
        fields = None
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                if f"] {tag} " in line:
                    fields = dict(re.findall(r"(\w+)=([-+0-9.eE]+)", line.split(f"{tag} ", 1)[1]))
        if fields is None:
            missing.append(part)
        else:
            fields["part"] = part
            rows.append(fields)
    return rows, missing


def stamp(rows):
    count = sum(int(r["telegrams"]) for r in rows)
    squares = sum(float(r["squares"]) for r in rows)
    mean = sum(float(r["sum"]) for r in rows) / count if count else 0.0
    rms = math.sqrt(squares / count) if count else math.inf
    per_part = ", ".join(f"{math.sqrt(float(r['squares']) / max(int(r['telegrams']), 1)):.2f}" for r in rows)
    text = f"{rms:.2f} ns RMS over {count} telegrams (mean {mean:+.2f} ns; parts {per_part})"
    return rms <= STAMP_RMS_NS and count >= 200, text


def exact(rows):
    worst = max(float(r["worst"]) for r in rows)
    count = sum(int(r["telegrams"]) for r in rows)
    return worst <= NOISE_FREE_TICKS, f"worst {worst:.2f} ticks over {count} telegrams"


def loss(rows):
    verdict = True
    parts = []
    for channel in range(3):
        mine = [r for r in rows if int(r["channel"]) == channel]
        bits = sum(int(r["bits"]) for r in mine)
        errors = sum(int(r["errors"]) for r in mine)
        joined = sum(int(r["joined"]) for r in mine)
        lost = sum(int(r["lost"]) for r in mine)
        pb = errors / bits if bits else 1.0
        ok = bits >= LOSS_BITS and pb <= LOSS_PB
        verdict = verdict and ok
        parts.append(f"channel {channel}: Pb {pb:.3e} ({errors}/{bits}), {lost} of {joined + lost} copies lost")
    return verdict, "; ".join(parts)


def acquisition(rows):
    passages = sum(int(r["passages"]) for r in rows)
    acquired = sum(int(r["acquired"]) for r in rows)
    share = acquired / passages if passages else 0.0
    per_part = ", ".join(r["acquired"] for r in rows)
    return (share >= ACQUISITION_SHARE and passages >= 200,
            f"{acquired} of {passages} passages ({100 * share:.1f}%; parts {per_part})")


def centre(rows):
    passages = sum(int(r["passages"]) for r in rows)
    squares = sum(float(r["squares"]) for r in rows)
    mean = sum(float(r["sum"]) for r in rows) / passages if passages else 0.0
    rms = math.sqrt(squares / passages) if passages else math.inf
    return (rms <= CENTRE_RMS_SHARE and passages >= 100,
            f"{100 * rms:.4f}% of contact RMS over {passages} passages (mean {100 * mean:+.4f}%)")


def slip(rows):
    steps = sum(int(r["steps"]) for r in rows)
    one_error = sum(int(r["one_error"]) for r in rows)
    recovered = sum(int(r["recovered"]) for r in rows)
    stamps = sum(int(r["stamps"]) for r in rows)
    jumps = sum(int(r["jumps"]) for r in rows)
    squares = sum(float(r["squares"]) for r in rows)
    rms = math.sqrt(squares / stamps) if stamps else math.inf
    ok = (steps >= SLIP_STEPS and one_error == steps and recovered == steps and jumps == 0
          and rms <= STAMP_RMS_NS)
    return ok, (f"{one_error} of {steps} steps with one differential error, {recovered} followed by a valid copy, "
                f"stamps after a step {rms:.2f} ns RMS over {stamps} with {jumps} off their candidate")


JUDGES = {
    "stamp": ("stamp-sum", stamp),
    "stamp_exact": ("exact-sum", exact),
    "stamp_winding": ("stamp-sum", stamp),
    "stamp_winding_exact": ("exact-sum", exact),
    "stamp_winding_masked": ("stamp-sum", stamp),
    "slip": ("slip-sum", slip),
    "loss": ("loss-sum", loss),
    "acquisition": ("acquisition-sum", acquisition),
    "centre": ("centre-sum", centre),
}


def main():
    if len(sys.argv) < 3:
        print("usage: targets_total.py LOGDIR TARGET:PARTS ...")
        return 2
    logs = Path(sys.argv[1])
    failed = 0
    for spec in sys.argv[2:]:
        target, parts = spec.split(":")
        tag, judge = JUDGES[target]
        rows, missing = sum_lines(logs, target, int(parts), tag)
        if missing:
            failed += 1
            print(f"targets_{target}: FAIL, no sum from parts {' '.join(map(str, missing))}")
            continue
        ok, text = judge(rows)
        failed += not ok
        print(f"targets_{target}: {'pass' if ok else 'FAIL'}, {text}")
    print(f"targets total: {len(sys.argv) - 2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
