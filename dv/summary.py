#!/usr/bin/env python3
# ============================================================================
# summary.py  Test result summary with the known-issues list
# ============================================================================
"""Reads the RESULT lines of every test target and prints one closing line.

A target that exited non-zero without a FAIL line crashed or did not build,
and counts as a failure. A failing test named in the known-issues list is
reported but does not fail the run.
"""

import argparse
import pathlib
import re
import sys

RESULT = re.compile(r"^RESULT\s+(\S+)\s+(PASS|FAIL)\b(.*)$")


def read_known(path):
    known = {}
    file = pathlib.Path(path)
    if not file.exists():
        return known
    for line in file.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", nargs="+", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    known = {}
    for path in args.known:
        known.update(read_known(path))
    passed = 0
    failed = 0
    known_failed = 0
    unexpected = []

    if not args.targets:
        print("no test target defined")
        return 1

    for target in args.targets:
        log = pathlib.Path(args.logs) / f"{target}.log"
        rc_file = pathlib.Path(args.logs) / f"{target}.rc"
        if not log.exists() or not rc_file.exists():
            unexpected.append(f"{target}: no log")
            failed += 1
            continue
        rc = int(rc_file.read_text().strip() or "1")
        fails_here = 0
        results_here = 0
        for line in log.read_text(errors="replace").splitlines():
            match = RESULT.match(line)
            if not match:
                continue
            results_here += 1
            name, verdict, detail = match.groups()
            if verdict == "PASS":
                passed += 1
            elif name in known:
                known_failed += 1
                fails_here += 1
                print(f"KNOWN {name}: {known[name]}")
            else:
                failed += 1
                fails_here += 1
                unexpected.append(f"{name}:{detail}")
        if results_here == 0:
            failed += 1
            unexpected.append(f"{target}: ran no test (exit {rc})")
        elif rc != 0 and fails_here == 0:
            failed += 1
            unexpected.append(f"{target}: exit {rc} without a failing test")

    for item in unexpected:
        print(f"UNEXPECTED {item}")
    if known_failed:
        print(f"known issues: {known_failed} failing tests listed in {' '.join(args.known)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
