#!/usr/bin/env python3
"""Collect the closing lines of every test log and print the suite's result."""
import pathlib
import re
import sys

CLOSING = re.compile(r"^(\d+) passed, (\d+) failed\s*$")
KNOWN = re.compile(r"``((?:unit|top)-[A-Za-z0-9_.]+)``")


HEADING = re.compile(r"^(\S.*)\n-+\n", re.MULTILINE)


def known_failures(path):
    # Only the names in the section of failing tests count, not names cited elsewhere in the list
    if not path.exists():
        return set()
    text = path.read_text()
    headings = list(HEADING.finditer(text))
    for index, heading in enumerate(headings):
        if heading.group(1).strip() == "Failing tests":
            end = headings[index + 1].start() if index + 1 < len(headings) else len(text)
            return set(KNOWN.findall(text[heading.end():end]))
    return set()


def closing_line(log):
    if not log.exists():
        return None
    result = None
    for line in log.read_text(errors="replace").splitlines():
        match = CLOSING.match(line.strip())
        if match:
            result = (int(match.group(1)), int(match.group(2)))
    return result


def main():
    log_dir = pathlib.Path(sys.argv[1])
    known = known_failures(pathlib.Path(sys.argv[2]))
    targets = sys.argv[3:]
    passed, failed, expected = [], [], []
    for target in targets:
        result = closing_line(log_dir / f"{target}.log")
        ok = result is not None and result[1] == 0 and result[0] > 0
        status = "pass" if ok else ("no result" if result is None else f"{result[1]} checks failed")
        if ok:
            passed.append(target)
            if target in known:
                print(f"  {target}: passes but is listed as a known issue")
        elif target in known:
            expected.append(target)
            status += " (known issue)"
        else:
            failed.append(target)
        print(f"  {target}: {status}")
    print(f"known issues failing as listed: {len(expected)}")
    print(f"tests: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
