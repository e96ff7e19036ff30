#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# =============================================================================

import argparse
import csv
import re
import shutil
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
ENABLED = Path(__file__).resolve().parent / "enabled.txt"
BUILD = REPO / "build" / "mutants"

# -----------------------------------------------------------------------------
# Units and their files
# -----------------------------------------------------------------------------

UNITS = {
    "regs": ["rtl/lyr_regs*.sv"],
    "sched": ["rtl/lyr_sched*.sv"],
    "prefetch": ["rtl/lyr_wqe_prefetch*.sv"],
    "qpc": ["rtl/lyr_qpc_store*.sv"],
    "seg": ["rtl/lyr_segmenter.sv", "rtl/lyr_seg_*.sv"],
    "dma": ["rtl/lyr_payload_dma*.sv", "rtl/lyr_dma_*.sv"],
    "hdr": ["rtl/lyr_hdr_builder*.sv"],
    "closer": ["rtl/lyr_icrc_closer*.sv", "rtl/lyr_crc32_d256.sv", "rtl/lyr_closer_*.sv"],
    "rtx": ["rtl/lyr_rtx*.sv"],
    "cmpl": ["rtl/lyr_cmpl_writer*.sv"],
}

# -----------------------------------------------------------------------------
# Fixed operator list, tried in this order
# -----------------------------------------------------------------------------

OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<![&|])&(?![&|=])", "|"),
    ("bitor_to_bitand", r"(?<![&|])\|(?![&|=])", "&"),
    ("lt_to_le", r"(?<![<>=])<(?![<=])", "<="),
    ("le_to_lt", r"(?<![<>])<=(?!=)", "<"),
    ("gt_to_ge", r"(?<![<>=-])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![<>])>=", ">"),
    ("plus_to_minus", r"(?<![+'])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-'])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|busy|state|held|hold|count|cnt|ptr|credit|full|empty|last|first|done|pending|"
    r"enable|grant|gnt|req|ack|sel|spent|round|tag|free|alloc|active|wake|stall|drop|err|push|pop|"
    r"rst|_ce\b|_we\b|pend|load",
    re.IGNORECASE,
)

SKIP_START = re.compile(
    r"^\s*(input|output|inout|parameter|localparam|typedef|module|endmodule|import|package|"
    r"function|endfunction|task|endtask|genvar|logic\b|wire\b|reg\b|assert|assume|cover|a_|c_|\$)"
)

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------


def unit_files(unit):
    files = []
    for pattern in UNITS[unit]:
        files.extend(sorted(REPO.glob(pattern)))
    return [path for path in files if not path.name.endswith("_pkg.sv")]


ASSIGN_TARGET = re.compile(
    r"(^|\)|\belse|\bbegin|:)\s*[A-Za-z_][\w.]*(\[[^\]]*\])*(\.[A-Za-z_]\w*)*\s*$"
)


def operator_matches(code, pattern):
    # a non-blocking assignment is not a comparison
    matches = []
    for match in re.finditer(pattern, code):
        if code[match.start(): match.end()] == "<=" and ASSIGN_TARGET.search(code[: match.start()]):
            continue
        matches.append(match)
    return matches


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_checks = 0
    result = []
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks += 1
            continue
        if in_checks and stripped.startswith("`endif"):
            in_checks -= 1
            continue
        if in_checks or not stripped or stripped.startswith(("//", "`", "*", "/*")):
            continue
        if SKIP_START.match(text):
            continue
        code = text.split("//")[0]
        if any(operator_matches(code, pattern) for _, pattern, _ in OPERATORS):
            result.append((number, text))
    return result


def mutate(text, seed_index):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        matches = operator_matches(code, pattern)
        if matches:
            match = matches[seed_index % len(matches)]
            new_code = code[: match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None, None


def shuf(items, count, seed):
    # shuf with a fixed random source, so a draw can be repeated exactly
    source = BUILD / f"random_source_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(items) + "\n"
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    return out.stdout.splitlines()


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

HEADER = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
PREAMBLE = (
    "# Deliberate test bugs (mutants). Each row is a one-line fault that is applied to a copy of the RTL,\n"
    "# never to the product, and must be caught by the test named in its last column.\n"
)


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    with TABLE.open() as handle:
        body = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(body, delimiter="\t"):
        rows.append(row)
    return rows


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(PREAMBLE)
        writer = csv.DictWriter(handle, fieldnames=HEADER, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def default_test(unit):
    unit_test = REPO / "dv" / "unit" / unit / f"test_{unit}.py"
    if unit_test.is_file():
        return f"unit:{unit}"
    return "top:test_basic"


def draw(count, seed):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control = []
    data = []
    for unit in UNITS:
        for path in unit_files(unit):
            rel = str(path.relative_to(REPO))
            for number, text in candidate_lines(path):
                if (rel, str(number)) in taken:
                    continue
                key = f"{unit}\t{rel}\t{number}"
                (control if CONTROL_WORDS.search(text.split("//")[0]) else data).append(key)
    picked = [(key, "control") for key in shuf(control, count // 2, seed)]
    picked += [(key, "data") for key in shuf(data, count - count // 2, seed + 1)]
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for index, (key, kind) in enumerate(picked):
        unit, rel, number = key.split("\t")
        text = (REPO / rel).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text, seed + index)
        rows.append(
            {
                "id": f"M{next_id:02d}",
                "unit": unit,
                "file": rel,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": text.strip(),
                "new": new.strip(),
                "test": default_test(unit),
            }
        )
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} mutants into {TABLE.relative_to(REPO)}")


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------


def enabled_units():
    if not ENABLED.is_file():
        return set()
    units = set()
    for line in ENABLED.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.add(line)
    return units


def apply(row, root):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row):
    root = BUILD / row["id"]
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(
            REPO / folder, root / folder, ignore=shutil.ignore_patterns("__pycache__", "mutants")
        )
    if not apply(row, root):
        return "line gone"
    kind, _, name = row["test"].partition(":")
    command = [sys.executable, str(root / "dv" / "run.py"), kind] + ([name] if name else [])
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    log = result.stdout + result.stderr
    (root / "run.log").write_text(log)
    if re.search(r"^FAIL  \S+ build:", log, re.MULTILINE):
        return "build error"
    return "killed" if result.returncode != 0 else "survived"


def run(ids, jobs):
    rows = read_table()
    units = enabled_units()
    selected = [row for row in rows if (row["id"] in ids if ids else row["unit"] in units)]
    if not selected:
        print("error: no mutant selected (enabled units: %s)" % (sorted(units) or "none"))
        return 1
    failures = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome in zip(selected, pool.map(run_one, selected)):
            print(f"{row['id']} {row['unit']:8s} {row['file']}:{row['line']} {outcome}")
            if outcome != "killed":
                failures += 1
    print(f"{len(selected) - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=20261220)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    return run(args.ids, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
