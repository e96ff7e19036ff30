#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge and judge RTL line and branch coverage
# =============================================================================

import argparse
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
COVERAGE_DIR = REPO / "build" / "coverage"
EXCLUSIONS = Path(__file__).resolve().parent / "coverage_exclusions.txt"
GOAL = 90.0


def load_exclusions():
    # one line each: path:line, a space, then the reason
    excluded = {}
    if not EXCLUSIONS.is_file():
        return excluded
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        place, _, reason = text.partition(" ")
        path, _, line = place.rpartition(":")
        if not path or not line.isdigit() or not reason.strip():
            raise SystemExit(f"error: {EXCLUSIONS.name}:{number}: expected 'path:line reason'")
        excluded[(path, int(line))] = reason.strip()
    return excluded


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


def main():
    parser = argparse.ArgumentParser(description="Merge coverage and compare it with the goal.")
    parser.add_argument("--files", action="store_true", help="list every file")
    arguments = parser.parse_args()

    data = sorted(path for path in COVERAGE_DIR.rglob("coverage.dat"))
    if not data:
        print("coverage: no coverage data, run the tests with --coverage first")
        return 1
    merged = COVERAGE_DIR / "merged.dat"
    info = COVERAGE_DIR / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    lines, branches = read_info(info)
    excluded = load_exclusions()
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

    if arguments.files:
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
    print(f"coverage: {len(excluded)} exclusions in {EXCLUSIONS.name}")
    return 1 if failed else 0


def percent(pair):
    hit, total = pair
    return 100.0 * hit / total if total else 0.0


if __name__ == "__main__":
    sys.exit(main())
