#!/usr/bin/env python3
# ============================================================================
# run_mutants.py  Applies each table mutant to a copy and runs its test
# ============================================================================
"""Runs every row of the mutant table against the test named in it.

Each mutant is applied to a private copy of rtl/ and the test target is built
from that copy. A mutant is killed when its test reports a failing case,
including a cycle-watchdog failure, or when a design assertion fires. A build error or a run without results is
not a kill. Survivors that are not waived in waivers.tsv fail the run, unless
the known-issues list names them while their test is written.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys


def load_rows(path):
    lines = pathlib.Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_waivers(path):
    file = pathlib.Path(path)
    waived = {}
    if file.exists():
        for line in file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                waived[ident] = reason
    return waived


# Tests that fail on the unmutated design cannot kill a mutant
KNOWN_TESTS = set()


def load_known_tests(paths):
    for path in paths:
        file = pathlib.Path(path)
        if file.exists():
            for line in file.read_text().splitlines():
                name = line.split(" ")[0].strip()
                if name and not name.startswith("#"):
                    KNOWN_TESTS.add(name)


def run_one(row, build):
    work = pathlib.Path(build) / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree("rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line-gone", ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # File lists name rtl/ paths, so the copy gets lists of its own
    copy_dir = work / "rtl"
    for file_list in copy_dir.glob("*.f"):
        text = file_list.read_text()
        text = re.sub(r"(^|\+incdir\+)rtl/", lambda m: m.group(1) + str(copy_dir) + "/",
                      text, flags=re.M)
        text = text.replace("+incdir+rtl\n", f"+incdir+{copy_dir}\n")
        file_list.write_text(text)

    log = work / "test.log"
    with log.open("w") as handle:
        result = subprocess.run(
            ["make", "--no-print-directory", row["test"],
             f"RTL_DIR={copy_dir}", f"BUILD={work / 'build'}",
             f"TOP_RTL_LIST_large={copy_dir / 'opk_large.f'}",
             f"TOP_RTL_LIST_small={copy_dir / 'opk_small.f'}", "JOBS=2"],
            stdout=handle, stderr=subprocess.STDOUT, timeout=1800)
    text = log.read_text(errors="replace")
    failing = set(re.findall(r"^RESULT (\S+) FAIL", text, re.M)) - KNOWN_TESTS
    if failing:
        return row["id"], "killed", ""
    if re.search(r"Assertion failed", text):
        return row["id"], "killed", "by an assertion"
    if not re.search(r"^RESULT \S+ PASS", text, re.M):
        return row["id"], "no-build", f"exit {result.returncode}"
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--ids", nargs="*", default=None)
    parser.add_argument("--known", default="dv/known_issues.txt")
    args = parser.parse_args()

    rows = load_rows(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = load_waivers(args.waivers)
    load_known_tests([args.known, "dv/tb/known_issues.txt"])
    known = {}
    known_file = pathlib.Path(args.known)
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            ident, _, reason = line.partition(" ")
            if re.fullmatch(r"M\d+", ident):
                known[ident] = reason.strip()
    if not rows:
        print("mutant table is empty")
        return 1

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.build) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, detail = future.result()
            outcomes[ident] = (verdict, detail)

    killed = 0
    bad = 0
    for row in rows:
        verdict, detail = outcomes[row["id"]]
        note = ""
        if verdict == "survived" and row["id"] in waived:
            note = f" waived: {waived[row['id']]}"
        elif verdict == "survived" and row["id"] in known:
            note = f" known issue: {known[row['id']]}"
        elif verdict != "killed":
            bad += 1
        else:
            killed += 1
        print(f"MUTANT {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{row['operator']} {verdict}{note} {detail}".rstrip())
    print(f"mutants: {killed} killed, {bad} not killed, {len(rows)} in table")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
