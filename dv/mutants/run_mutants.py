#!/usr/bin/env python3
# ============================================================================
# run_mutants.py  Runs each table mutant on an RTL copy
# ============================================================================
"""Runs every row of the mutant table against the test named in it.

Each mutant is applied to a private copy of rtl/ in a work folder that links
the rest of the repository, so the test builds from the copy with the same
relative paths as make test. A top-level copy starts from the object folder
of make test, and a unit testbench copy takes its unchanged objects from the
compiler cache.

A mutant is killed when a testbench reports a failing case, including its
cycle watchdog, or when a design assertion stops the run. A build error, a
crash, a wall-clock limit or a run without results is an error, never a kill.
A row whose test is eqy is proved equivalent on both builds by make
mutant_proofs, which is not part of make ci because the top-level proofs take
many minutes. The mutant run lists such rows without running them. An
undecided or failed proof is not a pass.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

REPO = pathlib.Path(__file__).resolve().parents[2]
BUILDS = ("large", "small")
BUILD_CFG = {"large": "OpkCfgLarge", "small": "OpkCfgSmall"}
MAX_WAIVERS = 2
TEST_LIMIT = 1800
PROOF_LIMIT = 3600


# A design assertion as Verilator prints it. Make echoes recipes that grep
# for "Assertion failed", and a testbench stops with its own fatal message,
# so only the message of an RTL file counts.
DESIGN_ASSERTION = r"^(?:\[\d+\] )?%(?:Error|Fatal): opk_(?!tb_)\w+\.sv:\d+: Assertion failed"


def load_rows(path):
    lines = pathlib.Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_pairs(path, separator):
    pairs = {}
    file = pathlib.Path(path)
    if file.exists():
        for line in file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, text = line.partition(separator)
                pairs[name.strip()] = text.strip()
    return pairs


# ----------------------------------------------------------------------------
# Work folder
# ----------------------------------------------------------------------------

def prepare(row, build):
    """Copies rtl/ with the fault applied; returns the work folder and a note."""
    work = pathlib.Path(build) / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", work / "rtl")
    for name in ("Makefile", "dv", "syn", "sw"):
        if (REPO / name).exists():
            (work / name).symlink_to(REPO / name)

    # Only rtl/ is a copy; the other folders link to the repository itself
    target = work / row["file"]
    if not row["file"].startswith("rtl/") or ".." in row["file"].split("/"):
        return None, f"{row['file']} is outside rtl/"
    if not target.is_file():
        return None, f"{row['file']} is gone"
    lines = target.read_text().splitlines(keepends=True)
    index, note = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None, note
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return work, note


def locate(lines, index, old):
    """Finds the line of a row; returns its index and a note, or None."""
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index, ""

    # Edits above the row move its line. The old text is taken only where it
    # occurs exactly once in the file, because a repeated line cannot tell
    # which copy the row meant.
    matches = [number for number, line in enumerate(lines) if line.strip() == old]
    if not matches:
        return None, f"old text of line {index + 1} is not in the file"
    if len(matches) > 1:
        found = ", ".join(str(number + 1) for number in matches[:4])
        return None, f"old text not at line {index + 1} and not unique (lines {found})"
    return matches[0], f"moved from line {index + 1} to {matches[0] + 1}"


def absolute_list(source, rtl_dir, out):
    """Writes a copy of a file list with absolute paths into rtl_dir."""
    text = source.read_text()
    text = re.sub(r"^rtl/", f"{rtl_dir}/", text, flags=re.M)
    text = re.sub(r"^\+incdir\+rtl$", f"+incdir+{rtl_dir}", text, flags=re.M)
    out.write_text(text)


# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

def simulate(row, work, known_tests, objects):
    target, _, tests = row["test"].partition(":")

    # A top-level copy starts from the object folder of make test, so that
    # make recompiles only the files of the changed module. The copy keeps the
    # file times, and the build rule replaces only the files whose text changed.
    seeded = None
    if target == "top_mutant":
        source = pathlib.Path(objects) / "top_large" / "obj"
        if source.is_dir():
            seeded = work / "build" / "top_large" / "obj"
            shutil.copytree(source, seeded, symlinks=True)
    command = ["make", "-C", str(work), "--no-print-directory", target,
               "BUILD=build", "JOBS=2", "TOP_MUTANT_UNIT=" + row["unit"]]
    if tests:
        command.append("TOP_MUTANT_TESTS=" + tests.replace(",", " "))
    log = work / "test.log"
    try:
        with log.open("w") as handle:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=TEST_LIMIT)
    except subprocess.TimeoutExpired:
        return "error", f"test target over the {TEST_LIMIT} s wall-clock limit"
    finally:
        if seeded:
            shutil.rmtree(seeded, ignore_errors=True)

    texts = [log.read_text(errors="replace")]
    texts += [run.read_text(errors="replace")
              for run in sorted((work / "build" / "top_logs").glob("*.log"))]
    no_verdict = set()
    failing = set()
    passing = 0
    asserted = False
    for text in texts:
        no_verdict |= set(re.findall(r"^NOVERDICT (\S+)", text, re.M))
        failing |= set(re.findall(r"^RESULT (\S+) FAIL", text, re.M))
        passing += len(re.findall(r"^RESULT \S+ PASS", text, re.M))
        asserted |= bool(re.search(DESIGN_ASSERTION, text, re.M))
    reported = failing - no_verdict - known_tests
    if reported:
        return "killed", "by " + ", ".join(sorted(reported)[:3])
    if asserted:
        return "killed", "by a design assertion"
    if no_verdict - known_tests:
        return "error", "no verdict from " + ", ".join(sorted(no_verdict)[:3])
    if not passing:
        return "error", f"no result, see {row['id']}/test.log"
    return "survived", ""


# ----------------------------------------------------------------------------
# Equivalence proof
# ----------------------------------------------------------------------------

def run_group(command, cwd, log, seconds):
    """Runs a command in its own process group; returns its exit code or None."""
    # abc hangs on a long TMPDIR when TERM is unset, so each run gets a short
    # scratch folder of its own in the system temporary folder
    with open(log, "a") as handle, tempfile.TemporaryDirectory(prefix="opk_eqy_") as scratch:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR=scratch))
        try:
            return process.wait(timeout=max(seconds, 1))
        except subprocess.TimeoutExpired:
            # eqy leaves make, yosys and sby behind when only it is stopped
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def read_status(folder):
    path = folder / "status"
    words = path.read_text().split() if path.is_file() else []
    return words[0] if words else ""


def partition_results(out, strategies, log, deadline):
    """Returns the verdict of every partition of an eqy run, by name.

    eqy ends the chain of a partition at an engine error, so the strategies
    behind the error are run here in their order. A partition is proved when
    one strategy passes and differs when one finds a counterexample. Anything
    else leaves it undecided.
    """
    listing = out / "partition.list"
    if not listing.is_file():
        return None
    results = {}
    for line in listing.read_text().splitlines():
        if not line.split():
            continue
        name = line.split()[1]
        verdict = "undecided"
        for strategy in strategies:
            folder = out / "strategies" / name / strategy
            if not (folder / "run.sh").is_file():
                continue
            status = read_status(folder)
            if not status and time.monotonic() < deadline:
                with open(log, "a") as handle:
                    handle.write(f"runner: strategy {strategy} on {name}, left by eqy\n")
                run_group(["bash", "run.sh"], folder, log, deadline - time.monotonic())
                status = read_status(folder)
            if status in ("PASS", "FAIL"):
                verdict = "proved" if status == "PASS" else "differs"
                break
        results[name] = verdict
    return results


def prove(row, work, jobs):
    # eqy runs in the copy, so every path it is given must be absolute
    work = work.resolve()
    folder = REPO / "dv" / "mutants" / "eqy"
    notes = []
    for build in BUILDS:
        template = folder / f"{row['id']}_{build}.eqy"
        if not template.exists():
            template = folder / f"{row['id']}.eqy"
        if not template.exists():
            return "error", f"no proof script for the {build} build"
        gold = work / f"gold_{build}.f"
        gate = work / f"gate_{build}.f"
        absolute_list(REPO / "rtl" / f"opk_{build}.f", REPO / "rtl", gold)
        absolute_list(work / "rtl" / f"opk_{build}.f", work / "rtl", gate)
        config = work / f"{row['id']}_{build}.eqy"
        text = template.read_text()
        for key, value in (("@GOLD@", gold), ("@GATE@", gate),
                           ("@CFG@", BUILD_CFG[build]), ("@BUILD@", build)):
            text = text.replace(key, str(value))
        config.write_text(text)
        strategies = re.findall(r"^\[strategy\s+(\S+)\]", text, re.M)
        out = work / f"eqy_{build}"
        log = work / f"eqy_{build}.log"
        log.write_text("")

        # -k lets the other partitions finish after an engine error in one
        start = time.monotonic()
        deadline = start + PROOF_LIMIT
        code = run_group(["eqy", "-f", "-k", "-j", str(jobs), "-d", str(out), str(config)],
                         work, log, PROOF_LIMIT)
        if code is None:
            return "error", f"eqy on the {build} build over the {PROOF_LIMIT} s limit"
        results = partition_results(out, strategies, log, deadline)
        if results is None:
            return "error", f"eqy made no partitions on the {build} build (exit {code})"
        if time.monotonic() > deadline:
            return "error", f"eqy on the {build} build over the {PROOF_LIMIT} s limit"
        differs = sorted(name for name, verdict in results.items() if verdict == "differs")
        undecided = sorted(name for name, verdict in results.items() if verdict == "undecided")
        with open(work / f"eqy_{build}.partitions", "w") as handle:
            for name in sorted(results):
                handle.write(f"{name}\t{results[name]}\n")
        if differs:
            return "not-equivalent", (f"eqy finds a difference on the {build} build in "
                                      + ", ".join(differs[:3]))
        if undecided or not results:
            return "error", (f"eqy undecided on the {build} build, {len(undecided)} of "
                             f"{len(results)} partitions open: " + ", ".join(undecided[:3]))
        notes.append(f"{build} ({len(results)} partitions, "
                     f"{time.monotonic() - start:.0f} s)")
    return "equivalent", "proved by eqy on the " + " and ".join(notes) + " builds"


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

def run_one(row, build, known_tests, proof_jobs, proofs, objects):
    start = time.monotonic()
    if row["test"] == "eqy" and not proofs:
        return row["id"], "proof-row", "eqy proof, run by make mutant_proofs and not here", 0.0
    work, moved = prepare(row, build)
    if work is None:
        return row["id"], "line-gone", moved, time.monotonic() - start
    if moved:
        print(f"mutant {row['id']} {row['file']} {moved}", flush=True)
    if row["test"] == "eqy":
        verdict, detail = prove(row, work, proof_jobs)
    else:
        verdict, detail = simulate(row, work, known_tests, objects)
    if moved:
        detail = f"{detail} ({moved})".lstrip()
    return row["id"], verdict, detail, time.monotonic() - start


# Unit test targets by the time of their mutant rows in the last full run,
# longest first, so that the longest rows do not start last
UNIT_ORDER = ("unit_fault_class", "unit_bus_voter", "unit_shadow_state", "unit_rollback",
              "unit_resync", "unit_align_voter", "unit_mode_pwr")


def cost_rank(row):
    # Unit testbenches run both builds and take longest, while a top-level
    # copy compiles one module and stops at its first failure
    test = row["test"].partition(":")[0]
    if test == "eqy":
        return 0
    if test in UNIT_ORDER:
        return 1 + UNIT_ORDER.index(test)
    if test.startswith("unit_"):
        return 1 + len(UNIT_ORDER)
    return 2 + len(UNIT_ORDER)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--proof-jobs", type=int, default=2)
    parser.add_argument("--ids", nargs="*", default=None)
    parser.add_argument("--proofs", action="store_true", help="only the rows proved by eqy")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--times", default=None, help="file for the time of each row")
    parser.add_argument("--objects", default=None,
                        help="build folder of make test, by default the parent of --build")
    args = parser.parse_args()

    rows = load_rows(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.proofs:
        rows = [row for row in rows if row["test"] == "eqy"]
    if not rows:
        print("no mutant row selected")
        return 1
    waived = load_pairs(args.waivers, "\t")
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers in {args.waivers}, at most {MAX_WAIVERS} allowed")
        return 1
    known_tests = set()
    for path in (args.known, "dv/tb/known_issues.txt"):
        known_tests |= set(load_pairs(path, " "))
    known_rows = {name: reason for name, reason in load_pairs(args.known, " ").items()
                  if re.fullmatch(r"M\d+", name)}

    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)
    objects = args.objects or str(pathlib.Path(args.build).resolve().parent)
    os.environ.setdefault("CCACHE_DIR", str(pathlib.Path(objects) / "ccache"))
    outcomes = {}
    ordered = sorted(rows, key=cost_rank)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.build, known_tests, args.proof_jobs,
                               args.proofs, objects)
                   for row in ordered]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, detail, seconds = future.result()
            outcomes[ident] = (verdict, detail, seconds)

    killed = proved = deferred = bad = 0
    for row in rows:
        verdict, detail, seconds = outcomes[row["id"]]
        note = detail
        if verdict == "killed":
            killed += 1
        elif verdict == "equivalent":
            proved += 1
        elif verdict == "proof-row":
            deferred += 1
        elif verdict in ("survived", "not-equivalent") and row["id"] in waived:
            note = f"waived: {waived[row['id']]}"
        elif verdict in ("survived", "not-equivalent") and row["id"] in known_rows:
            note = f"known issue: {known_rows[row['id']]}"
        else:
            bad += 1
        print(f"MUTANT {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{row['operator']} {verdict} {seconds:.0f}s {note}".rstrip())
    if args.times:
        with open(args.times, "w") as handle:
            for row in ordered:
                verdict, _, seconds = outcomes[row["id"]]
                handle.write(f"{row['id']}\t{row['test']}\t{verdict}\t{seconds:.1f}\n")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {deferred} left to "
          f"make mutant_proofs, {bad} not accounted for, {len(rows)} in table")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
