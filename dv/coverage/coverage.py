#!/usr/bin/env python3
# ============================================================================
# coverage.py  RTL code coverage and test-plan cover point check
# ============================================================================
"""Merges the coverage data of the regression and checks it.

Line and branch figures count only files under rtl/. A missing data file,
an unparsed record, a bad exclusion row or a missing input fails the check,
as does a figure under its threshold or a test-plan cover point without a
hit.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
REGIONS_SHOWN = 5
RECORD = re.compile(r"^C '(.*)' (\d+)$")



# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

def run_lines(path):
    lines = [line.split() for line in pathlib.Path(path).read_text().splitlines()]
    return [line for line in lines if line]


def data_files(build, unit_data, problems):
    """Returns the data file of every top-level and unit run."""
    logs = build / "top_logs"
    runs = build / "top_runs.txt"
    if not runs.is_file():
        problems.append(f"run list {runs.name} missing, make test has not run")
        return []
    expected = len(run_lines(runs))
    files = []
    stems = sorted(log.stem for log in logs.glob("*.log")) if logs.is_dir() else []
    if len(stems) != expected:
        problems.append(f"{len(stems)} top-level run logs for {expected} runs in the run list")
    for stem in stems:
        data = logs / f"{stem}.dat"
        if not data.is_file() or data.stat().st_size == 0:
            problems.append(f"no coverage data from run {stem}")
        else:
            files.append(data)

    for data in unit_data:
        if not data.is_file() or data.stat().st_size == 0:
            problems.append(f"no coverage data {data} from a unit testbench")
        else:
            files.append(data)
    return files


def merge(files, out):
    """Merges the data files with verilator_coverage; returns an error or None."""
    merged = out / "merged.dat"
    info = out / "merged.info"
    listing = out / "inputs.txt"
    listing.write_text("".join(f"{file}\n" for file in files))
    commands = (
        ["verilator_coverage", "--write", str(merged)] + [str(file) for file in files],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
    )
    for command in commands:
        try:
            result = subprocess.run(command, capture_output=True, text=True)
        except OSError as error:
            return f"verilator_coverage did not start: {error}"
        if result.returncode != 0:
            return f"verilator_coverage exit {result.returncode}: {result.stderr.strip()[:400]}"
    if not merged.is_file() or not info.is_file():
        return "verilator_coverage wrote no merged data"
    return None


def parse_points(path, problems):
    """Reads a coverage data file; returns one dict per point."""
    points = []
    for number, line in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = RECORD.match(line)
        if not match:
            problems.append(f"{path.name} line {number} not parsed")
            continue
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


def line_set(text, fallback):
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            return None
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def rtl_name(path):
    """Returns the path from rtl/ on, or None for a file outside rtl/."""
    parts = pathlib.PurePosixPath(path).parts
    if "rtl" not in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return "/".join(parts[index:])


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def load_exclusions(path, repo, problems):
    """Returns (file, first, last, reason) rows, each anchored on its text."""
    rows = []
    lines = pathlib.Path(path).read_text().splitlines()
    body = [line for line in lines if line.strip() and not line.startswith("#")]
    if not body or body[0].split("\t") != ["file", "lines", "text", "reason"]:
        problems.append(f"{path.name}: header must be file, lines, text, reason")
        return rows
    for line in body[1:]:
        fields = line.split("\t")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            problems.append(f"{path.name}: row without four filled fields: {line[:80]}")
            continue
        name, span, text, reason = (field.strip() for field in fields)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        source = repo / name
        if not match or not name.startswith("rtl/") or not source.is_file():
            problems.append(f"{path.name}: bad file or lines in row {name} {span}")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)

        # Edits above a row move its lines; the text of the first line finds
        # them again where it occurs exactly once
        source_lines = [item.strip() for item in source.read_text().splitlines()]
        if not (0 < first <= len(source_lines) and source_lines[first - 1] == text):
            found = [index + 1 for index, item in enumerate(source_lines) if item == text]
            if len(found) != 1:
                problems.append(f"{path.name}: text of {name} {span} not found once")
                continue
            last += found[0] - first
            first = found[0]
        rows.append((name, first, last, reason))
    return rows


def excluded(rows, name, line):
    return any(row[0] == name and row[1] <= line <= row[2] for row in rows)


# ----------------------------------------------------------------------------
# Cover points of the test plan
# ----------------------------------------------------------------------------

def plan_patterns(plan, problems):
    """Returns the name patterns of the cover point table of the test plan."""
    text = pathlib.Path(plan).read_text().splitlines()
    start = next((index for index, line in enumerate(text)
                  if re.match(r"^\d+\.\s+Cover points\s*$", line)), None)
    if start is None:
        problems.append("test plan has no Cover points section")
        return []
    rules = 0
    patterns = []
    for line in text[start + 2:]:
        if re.match(r"^=+\s+=+", line):
            rules += 1
            if rules == 3:
                break
            continue
        if rules == 2 and line.strip():
            patterns.append(line.split()[0])
    if rules != 3 or not patterns:
        problems.append("cover point table of the test plan not parsed")
    return patterns


def pattern_regex(pattern):
    # Capital words are placeholders (N, KIND, L, S)
    parts = re.split(r"([A-Z]+)", pattern)
    regex = "".join(r"[A-Za-z0-9_]+" if part.isupper() else re.escape(part) for part in parts)
    return re.compile(regex + "$")


def check_cover_points(args, problems):
    patterns = plan_patterns(args.plan, problems)
    names = [line.strip() for line in pathlib.Path(args.cover_points).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    regexes = [(pattern, pattern_regex(pattern)) for pattern in patterns]
    matched = collections.Counter()
    for name in names:
        owners = [pattern for pattern, regex in regexes if regex.match(name)]
        if len(owners) != 1:
            problems.append(f"cover point {name} matches {len(owners)} test-plan patterns")
        for owner in owners:
            matched[owner] += 1
    for pattern in patterns:
        if not matched[pattern]:
            problems.append(f"test-plan cover point {pattern} has no name in the list")

    totals = args.build / "top_cover.txt"
    hits = {}
    if not totals.is_file():
        problems.append("cover totals top_cover.txt missing, make test has not run")
        return names, hits
    for line in totals.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[0] != "COVER" or not fields[2].isdigit():
            problems.append(f"top_cover.txt line not parsed: {line[:80]}")
            continue
        hits[fields[1]] = int(fields[2])
    return names, hits


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def regions(lines):
    """Groups sorted line numbers into (first, last, count) runs."""
    groups = []
    for line in lines:
        if groups and line - groups[-1][1] <= 3:
            groups[-1] = (groups[-1][0], line, groups[-1][2] + 1)
        else:
            groups.append((line, line, 1))
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--cover-points", type=pathlib.Path, required=True)
    parser.add_argument("--plan", type=pathlib.Path, required=True)
    parser.add_argument("--unit-data", type=pathlib.Path, nargs="*", default=[])
    args = parser.parse_args()
    repo = pathlib.Path(__file__).resolve().parents[2]
    out = args.build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    report = []

    # Merge
    files = data_files(args.build, args.unit_data, problems)
    if not files:
        problems.append("no coverage data to merge")
    else:
        error = merge(files, out)
        if error:
            problems.append(error)
    merged = out / "merged.dat"
    points = parse_points(merged, problems) if merged.is_file() and files else []

    # Lines and branch arms of rtl/, summed over instances and builds
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    user_hits = collections.defaultdict(int)
    for point in points:
        name = rtl_name(point.get("f", ""))
        page = point.get("page", "")
        if name is None:
            continue
        if not point.get("l", "").isdigit():
            problems.append(f"point without a line in {name}")
            continue
        line = int(point["l"])
        if page.startswith("v_user"):
            user_hits[(name, line, point.get("o", ""))] += point["count"]
            continue
        if not page.startswith(("v_line", "v_branch")):
            continue

        # An implicit else arm has no lines of its own
        if "S" in point:
            covered = line_set(point["S"], line)
            if covered is None:
                problems.append(f"line set of {name}:{line} not parsed")
                continue
            for number in covered:
                line_hits[(name, number)] = max(line_hits[(name, number)], point["count"])
        if page.startswith("v_branch"):
            branch_hits[(name, line, point.get("n", "0"), point.get("o", ""))] += point["count"]
    if points and not line_hits:
        problems.append("merged data holds no line coverage of rtl/")
    if line_hits and not branch_hits:
        problems.append("merged data holds no branch arm of rtl/")

    rows = load_exclusions(args.exclusions, repo, problems)
    used_rows = set()

    # Per-file figures
    files_seen = sorted({name for name, _ in line_hits})
    summary = {}
    for name in files_seen:
        counts = {"lines": [0, 0, 0], "branches": [0, 0, 0]}
        missed_lines = []
        missed_branches = []
        for (file, line), count in sorted(line_hits.items()):
            if file != name:
                continue
            row = next((index for index, row in enumerate(rows)
                        if row[0] == name and row[1] <= line <= row[2]), None)
            if row is not None:
                counts["lines"][2] += 1
                used_rows.add(row)
                continue
            counts["lines"][1] += 1
            if count:
                counts["lines"][0] += 1
            else:
                missed_lines.append(line)
        for (file, line, column, comment), count in sorted(branch_hits.items()):
            if file != name:
                continue
            if excluded(rows, name, line):
                counts["branches"][2] += 1
                continue
            counts["branches"][1] += 1
            if count:
                counts["branches"][0] += 1
            else:
                missed_branches.append((line, comment))
        summary[name] = (counts, missed_lines, missed_branches)

    for index, row in enumerate(rows):
        if index not in used_rows:
            problems.append(f"exclusion {row[0]} {row[1]}-{row[2]} covers no line point")

    # Report
    report.append("Code coverage of rtl/ over the make test regression")
    report.append(f"data files merged: {len(files)}")
    report.append("")
    header = f"{'file':28} {'lines':>15} {'%':>6} {'excl':>5}  {'branches':>15} {'%':>6} {'excl':>5}"
    report.append(header)
    report.append("-" * len(header))
    total = {"lines": [0, 0, 0], "branches": [0, 0, 0]}
    for name in files_seen:
        counts = summary[name][0]
        for kind in total:
            total[kind] = [a + b for a, b in zip(total[kind], counts[kind])]
        line_hit, line_all, line_excl = counts["lines"]
        arm_hit, arm_all, arm_excl = counts["branches"]
        report.append(f"{pathlib.PurePosixPath(name).name:28} {line_hit:>7}/{line_all:<7} "
                      f"{percent(line_hit, line_all):6.1f} {line_excl:>5}  "
                      f"{arm_hit:>7}/{arm_all:<7} {percent(arm_hit, arm_all):6.1f} {arm_excl:>5}")
    report.append("-" * len(header))
    line_figure = percent(total["lines"][0], total["lines"][1])
    branch_figure = percent(total["branches"][0], total["branches"][1])
    report.append(f"{'total':28} {total['lines'][0]:>7}/{total['lines'][1]:<7} {line_figure:6.1f} "
                  f"{total['lines'][2]:>5}  {total['branches'][0]:>7}/{total['branches'][1]:<7} "
                  f"{branch_figure:6.1f} {total['branches'][2]:>5}")
    report.append(f"thresholds: lines {LINE_LIMIT:.0f} %, branches {BRANCH_LIMIT:.0f} % "
                  "after exclusions")
    listed = set()
    for listing in ("opk_large.f", "opk_small.f"):
        for entry in (repo / "rtl" / listing).read_text().split():
            if entry.startswith("rtl/") and entry.endswith(".sv") and entry not in files_seen:
                listed.add(entry)
    if listed:
        report.append("files of the build lists without line points: " + " ".join(sorted(listed)))

    # Uncovered regions, largest first
    report.append("")
    report.append("Uncovered regions per file (lines, largest first) and branch arms never taken")
    for name in files_seen:
        _, missed_lines, missed_branches = summary[name]
        if not missed_lines and not missed_branches:
            continue
        groups = sorted(regions(missed_lines), key=lambda group: (-group[2], group[0]))
        report.append(f"{name}: {len(missed_lines)} lines, {len(missed_branches)} branch arms")
        for first, last, count in groups[:REGIONS_SHOWN]:
            span = f"{first}" if first == last else f"{first}-{last}"
            report.append(f"  lines {span:12} {count} uncovered")
        if len(groups) > REGIONS_SHOWN:
            report.append(f"  and {len(groups) - REGIONS_SHOWN} smaller regions")
        arms = " ".join(f"{line}:{comment.split()[0]}" for line, comment in missed_branches[:12])
        if arms:
            more = len(missed_branches) - 12
            report.append(f"  arms {arms}" + (f" and {more} more" if more > 0 else ""))

    # Design cover properties
    report.append("")
    report.append("Design cover properties")
    if not user_hits:
        report.append("  none in the merged data")
    for (name, line, comment), count in sorted(user_hits.items()):
        report.append(f"  {name}:{line} {count} hits{'' if count else ' (never hit)'}")

    # Exclusions
    report.append("")
    report.append(f"Exclusions: {len(rows)} rows")
    for name, first, last, reason in rows:
        span = f"{first}" if first == last else f"{first}-{last}"
        report.append(f"  {name} {span}: {reason}")

    # Test-plan cover points
    names, hits = check_cover_points(args, problems)
    missed = [name for name in names if hits.get(name, 0) == 0]
    report.append("")
    report.append(f"Test-plan cover points: {len(names) - len(missed)} of {len(names)} hit")
    for name in missed:
        report.append(f"  never hit: {name}")

    # Verdict
    failures = list(problems)
    if total["lines"][1] and line_figure < LINE_LIMIT:
        failures.append(f"line coverage {line_figure:.1f} % below {LINE_LIMIT:.0f} %")
    if total["branches"][1] and branch_figure < BRANCH_LIMIT:
        failures.append(f"branch coverage {branch_figure:.1f} % below {BRANCH_LIMIT:.0f} %")
    if missed:
        failures.append(f"{len(missed)} test-plan cover points never hit")
    report.append("")
    for failure in failures:
        report.append(f"COVERAGE FAIL {failure}")
    report.append(f"coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, "
                  f"cover points {len(names) - len(missed)}/{len(names)}, "
                  + ("FAIL" if failures else "PASS"))
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    print(f"coverage: report in {out / 'report.txt'}, lcov data in {out / 'merged.info'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
