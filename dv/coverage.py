#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge and judge RTL and test plan coverage
# =============================================================================

import argparse
import json
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter, defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DV = REPO / "dv"
COVERAGE_DIR = REPO / "build" / "coverage"
EXCLUSIONS = DV / "coverage_exclusions.txt"
GOAL = 90.0
POINT_PREFIX = "cover:"


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------


def load_exclusions():
    # one line each: path:line or cover:point, a space, then the reason
    excluded = {}
    points = {}
    if not EXCLUSIONS.is_file():
        return excluded, points
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        place, _, reason = text.partition(" ")
        if not reason.strip():
            raise SystemExit(f"error: {EXCLUSIONS.name}:{number}: no reason given")
        if place.startswith(POINT_PREFIX):
            points[place[len(POINT_PREFIX):]] = reason.strip()
            continue
        path, _, line = place.rpartition(":")
        if not path or not line.isdigit():
            raise SystemExit(f"error: {EXCLUSIONS.name}:{number}: expected 'path:line reason' or 'cover:point reason'")
        excluded[(path, int(line))] = reason.strip()
    return excluded, points


# -----------------------------------------------------------------------------
# Line and branch coverage
# -----------------------------------------------------------------------------


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            source = Path(text[3:]).resolve()
        elif text.startswith("DA:"):
            line, hits = text[3:].split(",")[:2]
            lines[source][int(line)] = int(hits)
        elif text.startswith("BRDA:"):
            line, block, arm, hits = text[5:].split(",")
            key = (int(line), block, arm)
            branches[source][key] = 0 if hits == "-" else int(hits)
    return lines, branches


def judge_lines(excluded, list_files):
    data = sorted(path for path in COVERAGE_DIR.rglob("coverage.dat"))
    if not data:
        print("coverage: no line coverage data, run the tests with --coverage first")
        return True
    merged = COVERAGE_DIR / "merged.dat"
    info = COVERAGE_DIR / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    lines, branches = read_info(info)
    used_exclusions = set()
    rtl = (REPO / "rtl").resolve()
    totals = {"line": [0, 0], "branch": [0, 0]}
    rows = []
    for source in sorted(set(lines) | set(branches)):
        if rtl not in source.parents or source.parent != rtl:
            continue
        name = str(source.relative_to(REPO))
        counts = {"line": [0, 0], "branch": [0, 0]}
        for line, hits in lines[source].items():
            if (name, line) in excluded:
                used_exclusions.add((name, line))
                continue
            counts["line"][1] += 1
            counts["line"][0] += hits > 0
        for (line, _, _), hits in branches[source].items():
            if (name, line) in excluded:
                used_exclusions.add((name, line))
                continue
            counts["branch"][1] += 1
            counts["branch"][0] += hits > 0
        for kind in totals:
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        rows.append((name, counts))

    if list_files:
        for name, counts in rows:
            print(f"{name:40s} line {percent(counts['line']):6.1f}%  branch {percent(counts['branch']):6.1f}%")
    stale = set(excluded) - used_exclusions
    for name, line in sorted(stale):
        print(f"coverage: exclusion {name}:{line} names no coverage point")

    failed = bool(stale)
    for kind, (hit, total) in totals.items():
        figure = percent((hit, total))
        verdict = "met" if figure >= GOAL else "below the goal"
        print(f"coverage: {kind} {figure:.1f}% ({hit}/{total}), goal {GOAL:.0f}%, {verdict}")
        failed |= figure < GOAL
    print(f"coverage: {len(excluded)} line and branch exclusions in {EXCLUSIONS.name}")
    return failed


# -----------------------------------------------------------------------------
# Test plan cover points
# -----------------------------------------------------------------------------


def defined_points():
    sys.path.insert(0, str(DV))
    from tb.cover import POINTS

    return POINTS


def passing_tests(results):
    passed = set()
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError:
        return passed
    for case in root.iter("testcase"):
        if all(case.find(tag) is None for tag in ("failure", "error", "skipped")):
            passed.add(case.get("name", ""))
    return passed


def merge_points(points):
    """Hits and hitting tests of every point, from the passing tests of every simulator run."""
    hits = Counter()
    tests = Counter()
    problems = []
    runs = 0
    for path in sorted(COVERAGE_DIR.rglob("cover*.json")):
        results = path.with_name(path.stem.replace("cover", "results", 1) + ".xml")
        name = path.relative_to(REPO)

        # a restart's file older than its module's first run is left from an earlier run
        first = path.with_name("cover.json")
        if path != first and first.is_file() and path.stat().st_mtime < first.stat().st_mtime:
            continue
        if not results.is_file():
            problems.append(f"{name} has no results file beside it")
            continue
        runs += 1
        passed = passing_tests(results)
        for test, counts in json.loads(path.read_text())["tests"].items():
            if test not in passed:
                continue
            for point, count in counts.items():
                if point not in points:
                    problems.append(f"{name}: {test} hit {point}, which is not defined")
                    continue
                hits[point] += count
                tests[point] += 1
    if not runs:
        problems.append("no cover point data, run the top-level tests with --coverage first")
    return hits, tests, problems


def judge_points(excluded):
    points = defined_points()
    hits, tests, problems = merge_points(points)
    for problem in problems:
        print(f"coverage: {problem}")
    failed = bool(problems)

    print(f"{'cover point':36s} {'hits':>9s} {'tests':>6s}")
    missed = []
    for point in points:
        note = ""
        if not hits[point]:
            if point in excluded:
                note = f"  excluded: {excluded[point]}"
            else:
                note = "  never hit"
                missed.append(point)
        print(f"{point:36s} {hits[point]:9d} {tests[point]:6d}{note}")
    for point in sorted(set(excluded) - set(points)):
        print(f"coverage: exclusion cover:{point} names no cover point")
        failed = True
    for point in sorted(p for p in excluded if hits[p]):
        print(f"coverage: excluded cover point {point} was hit")
        failed = True

    hit = sum(1 for point in points if hits[point])
    print(f"coverage: cover points {hit}/{len(points)} hit, {len(missed)} never hit, "
          f"{sum(1 for p in points if p in excluded)} excluded")
    return failed or bool(missed)


def main():
    parser = argparse.ArgumentParser(description="Merge coverage and compare it with the goals.")
    parser.add_argument("--files", action="store_true", help="list every file")
    parser.add_argument("--points-only", action="store_true", help="judge the test plan cover points alone")
    arguments = parser.parse_args()

    excluded, excluded_points = load_exclusions()
    failed = False
    if not arguments.points_only:
        failed |= judge_lines(excluded, arguments.files)
    failed |= judge_points(excluded_points)
    return 1 if failed else 0


def percent(pair):
    hit, total = pair
    return 100.0 * hit / total if total else 0.0


if __name__ == "__main__":
    sys.exit(main())
