#!/usr/bin/env python3
# ============================================================================
# coverage.py  RTL code coverage and test-plan cover point check
# ============================================================================
"""Merges the coverage data of the last make test and checks it.

Line and branch figures count files under rtl/ only. A missing data file, an
unparsed record, a bad exclusion row or a missing input fails the check, as
does a figure under its limit or a test-plan cover point without a hit.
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
ARMS_SHOWN = 12
REGION_GAP = 3
RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION_HEADER = ["file", "lines", "text", "reason"]


# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------

def data_files(build, unit_data, problems):
    """Returns the data file of every top-level and unit run."""
    logs = build / "top_logs"
    runs = build / "top_runs.txt"
    stems = sorted(log.stem for log in logs.glob("*.log")) if logs.is_dir() else []
    if not runs.is_file():
        problems.append(f"run list {runs} missing, make test has not run")
    else:
        expected = len([line for line in runs.read_text().splitlines() if line.strip()])
        if len(stems) != expected:
            problems.append(f"{len(stems)} top-level run logs for {expected} runs in the run list")

    files = []
    for data in [logs / f"{stem}.dat" for stem in stems] + list(unit_data):
        if data.is_file() and data.stat().st_size > 0:
            files.append(data)
        else:
            problems.append(f"no coverage data file {data.name} in {data.parent}")
    return files


def merge(files, out):
    """Merges the data files with verilator_coverage; returns an error or None."""
    merged = out / "merged.dat"
    info = out / "merged.info"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    (out / "inputs.txt").write_text("".join(f"{file}\n" for file in files))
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
    """Reads a coverage data file; returns one dict of keys per point."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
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


def collect(points, problems):
    """Sums lines, branch arms and cover properties of rtl/ over instances."""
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
        # Verilator files case items under lines; they are branch arms here
        if page.startswith("v_branch") or point.get("o") == "case":
            branch_hits[(name, line, point.get("n", "0"), point.get("o", ""))] += point["count"]

    if points and not line_hits:
        problems.append("merged data holds no line of rtl/")
    if line_hits and not branch_hits:
        problems.append("merged data holds no branch arm of rtl/")
    return line_hits, branch_hits, user_hits


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def load_exclusions(path, repo, problems):
    """Returns (file, first, last, reason) rows, each anchored on its text."""
    rows = []
    if not path.is_file():
        problems.append(f"exclusion file {path} missing")
        return rows
    body = [line for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    if not body or body[0].split("\t") != EXCLUSION_HEADER:
        problems.append(f"{path.name}: header must be {', '.join(EXCLUSION_HEADER)}")
        return rows
    for line in body[1:]:
        fields = line.split("\t")
        if len(fields) != len(EXCLUSION_HEADER) or not all(field.strip() for field in fields):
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

        # Edits above a row move its lines. The text of the first line finds
        # them again only where it occurs exactly once in the file.
        source_lines = [item.strip() for item in source.read_text().splitlines()]
        if not (0 < first <= len(source_lines) and source_lines[first - 1] == text):
            found = [index + 1 for index, item in enumerate(source_lines) if item == text]
            if len(found) != 1:
                problems.append(f"{path.name}: text of row {name} {span} not found once")
                continue
            last += found[0] - first
            first = found[0]
        rows.append((name, first, last, reason))
    return rows


def row_of(rows, name, line):
    return next((index for index, row in enumerate(rows)
                 if row[0] == name and row[1] <= line <= row[2]), None)


# ----------------------------------------------------------------------------
# Test-plan cover points
# ----------------------------------------------------------------------------

def plan_patterns(plan, problems):
    """Returns the name patterns of the cover point table of the test plan."""
    text = plan.read_text().splitlines() if plan.is_file() else []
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
        # An indented line continues the event text of the row above
        if rules == 2 and line.strip() and not line[0].isspace():
            patterns.append(line.split()[0])
    if rules != 3 or not patterns:
        problems.append("cover point table of the test plan not parsed")
    return patterns


def pattern_regex(pattern):
    # Capital words are placeholders (N, KIND, L, S)
    parts = re.split(r"([A-Z]+)", pattern)
    regex = "".join(r"[A-Za-z0-9_]+" if part.isupper() else re.escape(part) for part in parts)
    return re.compile(regex + "$")


def cover_points(args, problems):
    """Returns the listed cover point names and the regression totals."""
    patterns = [(pattern, pattern_regex(pattern))
                for pattern in plan_patterns(args.plan, problems)]
    names = []
    if args.cover_points.is_file():
        names = [line.strip() for line in args.cover_points.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
    if not names:
        problems.append(f"cover point list {args.cover_points} missing or empty")

    matched = collections.Counter()
    for name in names:
        owners = [pattern for pattern, regex in patterns if regex.match(name)]
        if len(owners) != 1:
            problems.append(f"cover point {name} matches {len(owners)} test-plan patterns")
        matched.update(owners)
    for pattern, _ in patterns:
        if not matched[pattern]:
            problems.append(f"test-plan cover point {pattern} has no name in the list")

    totals = args.build / "top_cover.txt"
    hits = {}
    if not totals.is_file():
        problems.append(f"cover totals {totals} missing, make test has not run")
        return names, hits
    for line in totals.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[0] != "COVER" or not fields[2].isdigit():
            problems.append(f"{totals.name} line not parsed: {line[:80]}")
            continue
        hits[fields[1]] = int(fields[2])
    return names, hits


def known_misses(path, names, problems):
    """Returns the listed known misses, name to reason."""
    known = {}
    if not path.is_file():
        problems.append(f"known-miss list {path} missing")
        return known
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) != 2 or fields[0] not in names:
            problems.append(f"{path.name} line not parsed or not a listed cover point: {line[:80]}")
            continue
        known[fields[0]] = fields[1]
    return known


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def regions(lines):
    """Groups sorted line numbers into (first, last, count) runs."""
    groups = []
    for line in lines:
        if groups and line - groups[-1][1] <= REGION_GAP:
            groups[-1] = (groups[-1][0], line, groups[-1][2] + 1)
        else:
            groups.append((line, line, 1))
    return groups


def file_figures(name, line_hits, branch_hits, rows, used_rows):
    """Returns [hit, counted, excluded] of lines and arms and the misses."""
    lines = [0, 0, 0]
    arms = [0, 0, 0]
    missed_lines = []
    missed_arms = []
    for (file, line), count in sorted(line_hits.items()):
        if file != name:
            continue
        row = row_of(rows, name, line)
        if row is not None:
            lines[2] += 1
            used_rows.add(row)
        elif count:
            lines[0] += 1
            lines[1] += 1
        else:
            lines[1] += 1
            missed_lines.append(line)
    for (file, line, _, comment), count in sorted(branch_hits.items()):
        if file != name:
            continue
        row = row_of(rows, name, line)
        if row is not None:
            arms[2] += 1
            used_rows.add(row)
        elif count:
            arms[0] += 1
            arms[1] += 1
        else:
            arms[1] += 1
            missed_arms.append((line, comment))
    return lines, arms, missed_lines, missed_arms


def figure_row(label, lines, arms):
    return (f"{label:28} {lines[0]:>6}/{lines[1]:<6} {percent(lines[0], lines[1]):6.1f} "
            f"{lines[2]:>5}   {arms[0]:>5}/{arms[1]:<5} {percent(arms[0], arms[1]):6.1f} "
            f"{arms[2]:>5}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--cover-points", type=pathlib.Path, required=True)
    parser.add_argument("--plan", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--unit-data", type=pathlib.Path, nargs="*", default=[])
    args = parser.parse_args()
    repo = pathlib.Path(__file__).resolve().parents[2]
    out = args.build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    # Merge and sum
    files = data_files(args.build, args.unit_data, problems)
    points = []
    if not files:
        problems.append("no coverage data to merge")
    else:
        error = merge(files, out)
        if error:
            problems.append(error)
        else:
            points = parse_points(out / "merged.dat", problems)
    line_hits, branch_hits, user_hits = collect(points, problems)
    rows = load_exclusions(args.exclusions, repo, problems)

    # Per-file figures
    report = ["Code coverage of rtl/ over the last make test", f"data files merged: {len(files)}", ""]
    header = f"{'file':28} {'lines':>13} {'%':>6} {'excl':>5}   {'arms':>11} {'%':>6} {'excl':>5}"
    report += [header, "-" * len(header)]
    used_rows = set()
    total_lines = [0, 0, 0]
    total_arms = [0, 0, 0]
    misses = {}
    for name in sorted({file for file, _ in line_hits}):
        lines, arms, missed_lines, missed_arms = file_figures(name, line_hits, branch_hits,
                                                              rows, used_rows)
        total_lines = [a + b for a, b in zip(total_lines, lines)]
        total_arms = [a + b for a, b in zip(total_arms, arms)]
        misses[name] = (missed_lines, missed_arms)
        report.append(figure_row(pathlib.PurePosixPath(name).name, lines, arms))
    report += ["-" * len(header), figure_row("total", total_lines, total_arms)]
    line_figure = percent(total_lines[0], total_lines[1])
    branch_figure = percent(total_arms[0], total_arms[1])
    report.append(f"limits: lines {LINE_LIMIT:.0f} %, branch arms {BRANCH_LIMIT:.0f} %, "
                  "excluded points not counted")
    for index, row in enumerate(rows):
        if index not in used_rows:
            problems.append(f"exclusion {row[0]} {row[1]}-{row[2]} excludes no counted point")

    listed = set()
    for listing in ("opk_large.f", "opk_small.f"):
        for entry in (repo / "rtl" / listing).read_text().split():
            if entry.startswith("rtl/") and entry.endswith(".sv") and entry not in misses:
                listed.add(entry)
    if listed:
        report.append("files of the build lists without counters: " + " ".join(sorted(listed)))

    # Uncovered regions, largest first
    report += ["", "Uncovered lines (regions, largest first) and branch arms never taken"]
    for name, (missed_lines, missed_arms) in misses.items():
        if not missed_lines and not missed_arms:
            continue
        groups = sorted(regions(missed_lines), key=lambda group: (-group[2], group[0]))
        report.append(f"{name}: {len(missed_lines)} lines, {len(missed_arms)} arms")
        for first, last, count in groups[:REGIONS_SHOWN]:
            span = f"{first}" if first == last else f"{first}-{last}"
            report.append(f"  lines {span:12} {count} uncovered")
        if len(groups) > REGIONS_SHOWN:
            report.append(f"  and {len(groups) - REGIONS_SHOWN} smaller regions")
        if missed_arms:
            arms = " ".join(f"{line}:{comment}" for line, comment in missed_arms[:ARMS_SHOWN])
            more = len(missed_arms) - ARMS_SHOWN
            report.append(f"  arms {arms}" + (f" and {more} more" if more > 0 else ""))

    # Design cover properties, reported without a limit
    report += ["", "Cover properties of the design"]
    if not user_hits:
        report.append("  none in the merged data")
    for (name, line, _), count in sorted(user_hits.items()):
        report.append(f"  {name}:{line} {count} hits" + ("" if count else " (never hit)"))

    report += ["", f"Exclusions: {len(rows)} rows"]
    for name, first, last, reason in rows:
        span = f"{first}" if first == last else f"{first}-{last}"
        report.append(f"  {name} {span}: {reason}")

    # Test-plan cover points
    names, hits = cover_points(args, problems)
    never = [name for name in names if hits.get(name, 0) == 0]
    known = known_misses(args.known, names, problems)
    missed = [name for name in never if name not in known]
    report += ["", f"Test-plan cover points: {len(names) - len(never)} of {len(names)} hit"]
    report += [f"  never hit: {name}" for name in missed]
    report += [f"  never hit, known: {name} ({known[name]})" for name in never if name in known]
    report += [f"  listed as known but hit: {name}" for name in known if hits.get(name, 0)]

    # Verdict
    failures = list(problems)
    if not total_lines[1] or line_figure < LINE_LIMIT:
        failures.append(f"line coverage {line_figure:.1f} % under {LINE_LIMIT:.0f} %")
    if not total_arms[1] or branch_figure < BRANCH_LIMIT:
        failures.append(f"branch coverage {branch_figure:.1f} % under {BRANCH_LIMIT:.0f} %")
    if missed:
        failures.append(f"{len(missed)} test-plan cover points never hit")
    report.append("")
    report += [f"COVERAGE FAIL {failure}" for failure in failures]
    report.append(f"coverage: lines {line_figure:.1f} %, branch arms {branch_figure:.1f} %, "
                  f"cover points {len(names) - len(never)}/{len(names)} "
                  f"({len(never) - len(missed)} known misses), "
                  + ("FAIL" if failures else "PASS"))
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    print(f"coverage: report in {out / 'report.txt'}, lcov data in {out / 'merged.info'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
