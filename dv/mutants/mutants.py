#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# =============================================================================

import argparse
import ast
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
WAIVERS = Path(__file__).resolve().parent / "waivers.txt"
BUILD = REPO / "build" / "mutants"

# Seconds a mutant's simulation or proof may run. Each unit test stops itself on a hang long
# before this, so reaching it is reported as hung and counts as a survivor, never a kill.
SIM_LIMIT = 1200
PROOF_LIMIT = 3600
PROOF_JOBS = 1
PROVERS = ("eqy", "sby")
MAX_WAIVERS = 2
HUNG = re.compile(r"simulator exit code (137|-9)\b")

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
    "demux": ["rtl/lyr_rec_demux.sv"],
    "axi": ["rtl/lyr_axi_master.sv"],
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
    "# never to the product, and must be caught by the test named in its last column: a unit or top-level\n"
    "# test module, then after a double colon the tests of it that run. An equivalent mutant names its eqy\n"
    "# or sby proof there instead, and a waived one names waived, with its reason in waivers.txt.\n"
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


def draw(count, seed, only_unit=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    control = []
    data = []
    for unit in [only_unit] if only_unit else UNITS:
        for path in unit_files(unit):
            rel = str(path.relative_to(REPO))
            for number, text in candidate_lines(path):
                if (rel, str(number)) in taken or (rel, text.strip()) in taken_text:
                    continue
                key = f"{unit}\t{rel}\t{number}"
                (control if CONTROL_WORDS.search(text.split("//")[0]) else data).append(key)
    # Half of the whole table is control logic, so a later draw makes up the class that left. A draw
    # in one unit also takes at least half its own rows from control logic.
    have_control = sum(row["class"] == "control" for row in rows)
    control_count = min(count, max(0, (len(rows) + count) // 2 - have_control))
    if only_unit:
        control_count = min(count, max(control_count, (count + 1) // 2))
    picked = [(key, "control") for key in shuf(control, control_count, seed)] if control_count else []
    data_count = count - len(picked)
    picked += [(key, "data") for key in shuf(data, data_count, seed + 1)] if data_count else []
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


def locate(row, lines):
    # Edits above a row move its line, so the old text is looked for nearest the recorded number.
    # A row whose text occurs nowhere, or twice at the same distance, has lost its line.
    recorded = int(row["line"]) - 1
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None
    found.sort(key=lambda index: abs(index - recorded))
    if len(found) > 1 and abs(found[0] - recorded) == abs(found[1] - recorded):
        return None
    return found[0]


def apply(row, root):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def skipped(folder, names):
    # Tests read files from all over the tree (the register header, for one), so all of it is copied.
    skip = {"__pycache__"}
    if Path(folder) == REPO:
        skip |= {".git", "build"}
    return [name for name in names if name in skip]


def copy_sources(root, gold):
    if root.exists():
        shutil.rmtree(root)
    shutil.copytree(REPO, root, ignore=skipped)
    if gold:
        shutil.copytree(REPO / "rtl", root / "gold")


def read_waivers():
    waivers = {}
    if WAIVERS.is_file():
        for line in WAIVERS.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                key, _, reason = line.partition(" ")
                waivers[key] = reason.strip()
    return waivers


def test_spec(test):
    # unit:NAME or top:MODULE, then ::TEST,TEST for the narrowest tests that kill the row
    kind, _, rest = test.partition(":")
    name, _, tests = rest.partition("::")
    return kind, name, tests


def unwatched_tests(path):
    # A test without a timeout runs a hung mutant into the wall-clock limit, where it is no kill.
    names = []
    for node in ast.parse(path.read_text()).body:
        if not isinstance(node, ast.AsyncFunctionDef):
            continue
        for decorator in node.decorator_list:
            call = decorator if isinstance(decorator, ast.Call) else None
            target = call.func if call else decorator
            if isinstance(target, ast.Attribute) and target.attr == "test":
                if not call or not any(keyword.arg == "timeout_time" for keyword in call.keywords):
                    names.append(node.name)
    return names


def simulator_environment():
    # Mutant builds differ from each other in one module, so a compiler cache saves most of each.
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.update(
            OBJCACHE="ccache",
            CCACHE_DIR=str(BUILD / "ccache"),
            CCACHE_BASEDIR=str(BUILD),
            CCACHE_NOHASHDIR="1",
            CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime",
        )
    return environment


def run_test(row, root):
    kind, name, tests = test_spec(row["test"])
    if kind == "unit":
        folder = root / "dv" / "unit" / name
        for path in [folder / f"test_{name}.py"] + sorted(folder.glob(f"test_{name}_*.py")):
            unwatched = unwatched_tests(path)
            if unwatched:
                return f"no timeout on {', '.join(unwatched)}"
    command = [sys.executable, str(root / "dv" / "run.py"), "--timeout", str(SIM_LIMIT), "-j", "1", kind]
    command += [name] if name else []
    command += ["-k", tests] if tests else []
    result = subprocess.run(command, cwd=root, capture_output=True, text=True, env=simulator_environment())
    log = result.stdout + result.stderr
    (root / "run.log").write_text(log)
    if re.search(r"^FAIL  \S+ build:", log, re.MULTILINE):
        return "build error"
    if HUNG.search(log):
        return "hung"
    if result.returncode == 0:
        return "survived"

    # Only a test that ran and failed is a kill, never a runner that could not start.
    failed = re.findall(r"^FAIL  (\S+::\S+)", log, re.MULTILINE)
    if not failed:
        return "run error"
    more = f" and {len(failed) - 1} more" if len(failed) > 1 else ""
    return f"killed by {failed[0]}{more}"


def run_proof(row, root):
    # The proof reads the original RTL from gold/ and the mutated copy from rtl/.
    # An eqy proof matches the two copies' registers, which a reset-value mutant
    # defeats, so such a row names a miter proved from reset by sby instead.
    kind, _, name = row["test"].partition(":")
    proof = REPO / name
    if not proof.is_file():
        return "no proof"
    if kind == "sby":
        command = ["sby", "-f", "-d", "proof", str(proof)]
    else:
        command = ["eqy", "-f", "-j", str(PROOF_JOBS), "-d", "proof", str(proof)]
    environment = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(
            command, cwd=root, capture_output=True, text=True, env=environment, timeout=PROOF_LIMIT
        )
    except FileNotFoundError:
        return "no prover"
    except subprocess.TimeoutExpired:
        return "proof timed out"
    log = result.stdout + result.stderr
    (root / "run.log").write_text(log)
    if result.returncode == 0 and "DONE (PASS" in log:
        return "proved"
    return "not proved"


def run_one(row):
    root = BUILD / row["id"]
    kind = row["test"].partition(":")[0]
    if kind == "waived":
        return "waived" if read_waivers().get(row["id"]) else "no reason in waivers.txt"
    copy_sources(root, gold=kind in PROVERS)
    line = apply(row, root)
    if line is None:
        return "line gone"
    outcome = run_proof(row, root) if kind in PROVERS else run_test(row, root)

    # A killed row keeps its log, but its simulator build is large and is not needed again
    if outcome.startswith("killed"):
        shutil.rmtree(root / "build", ignore_errors=True)
    return outcome if str(line) == row["line"] else f"{outcome} (at line {line})"


def run_control(test):
    # A kill counts only where the same test passes on an unmutated copy.
    kind, name, _ = test_spec(test)
    root = BUILD / f"control_{kind}_{name}"
    copy_sources(root, gold=False)
    return run_test({"test": test}, root)


def control_tests(rows):
    # One control per unit or top-level module runs every test that its rows name.
    named = {}
    for row in rows:
        kind, name, tests = test_spec(row["test"])
        if kind not in ("unit", "top"):
            continue
        key = f"{kind}:{name}"
        wanted = named.setdefault(key, set())
        if wanted is not None and tests:
            wanted.update(test.strip() for test in tests.split(",") if test.strip())
        else:
            named[key] = None
    return {key: key + ("::" + ",".join(sorted(tests)) if tests else "") for key, tests in named.items()}


def control_key(row):
    kind, name, _ = test_spec(row["test"])
    return f"{kind}:{name}"


PASSING = ("killed", "proved", "waived")


def run(ids, jobs):
    rows = read_table()
    units = enabled_units()
    selected = [row for row in rows if (row["id"] in ids if ids else row["unit"] in units)]
    if not selected:
        print("error: no mutant selected (enabled units: %s)" % (sorted(units) or "none"))
        return 1
    waived = {row["id"] for row in rows if row["test"] == "waived"} | set(read_waivers())
    if len(waived) > MAX_WAIVERS:
        print(f"error: {len(waived)} mutants waived, at most {MAX_WAIVERS} are allowed")
        return 1
    failures = 0
    controls = control_tests(selected)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        # Proofs take longest and need no control, so they start first. A row does not wait for its
        # control, whose result is applied when the row is reported.
        pending = {
            row["id"]: pool.submit(run_one, row) for row in selected if control_key(row) not in controls
        }
        control_runs = {key: pool.submit(run_control, test) for key, test in controls.items()}
        for row in selected:
            if row["id"] not in pending:
                pending[row["id"]] = pool.submit(run_one, row)

        broken = set()
        for key, future in control_runs.items():
            outcome = future.result()
            print(f"control  {controls[key]:48s} {'passes' if outcome == 'survived' else outcome}", flush=True)
            if outcome != "survived":
                broken.add(key)
        for row in selected:
            outcome = pending[row["id"]].result()
            if control_key(row) in broken:
                outcome = "test fails without the mutant"
            print(f"{row['id']} {row['unit']:8s} {row['file']}:{row['line']} {outcome}", flush=True)
            if not outcome.startswith(PASSING):
                failures += 1
    print(f"{len(selected) - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=20261220)
    draw_parser.add_argument("--unit", choices=sorted(UNITS), help="draw only in this unit")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("-j", "--jobs", type=int, default=3)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed, args.unit)
        return 0
    return run(args.ids, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
