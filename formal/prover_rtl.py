#!/usr/bin/env python3
"""Copy RTL files for the prover without their concurrent assertions."""

import argparse
import pathlib
import re
import sys

# A labelled concurrent assertion runs from its label to the closing semicolon
ASSERTION = re.compile(r"^[ \t]*\w+[ \t]*:[ \t]*\n?[ \t]*assert property[ \t]*\((?:[^;])*?\);[ \t]*\n",
                       re.MULTILINE | re.DOTALL)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--fault", nargs=3, metavar=("FILE", "FROM", "TO"),
                        help="plant a fault by replacing FROM with TO once in FILE")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name in args.files:
        text = pathlib.Path(name).read_text()
        stripped, count = ASSERTION.subn("", text)
        if "assert property" in stripped:
            sys.exit("prover_rtl: %s keeps an assertion the pattern did not match" % name)
        if args.fault and pathlib.Path(name).name == args.fault[0]:
            if stripped.count(args.fault[1]) != 1:
                sys.exit("prover_rtl: the planted fault does not match exactly once in %s" % name)
            stripped = stripped.replace(args.fault[1], args.fault[2])
            print("prover_rtl: planted a fault in %s" % name)
        (out / pathlib.Path(name).name).write_text(stripped)
        print("prover_rtl: %s, %d assertions removed" % (name, count))
    return 0


if __name__ == "__main__":
    sys.exit(main())
