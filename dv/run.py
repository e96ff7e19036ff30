#!/usr/bin/env python3
# =============================================================================
# run.py : build and run the unit and top-level cocotb tests
# =============================================================================

import argparse
import ast
import fnmatch
import multiprocessing
import os
import re
import sys
import time
import traceback
import xml.etree.ElementTree as ElementTree
from concurrent.futures import FIRST_COMPLETED, ProcessPoolExecutor, wait
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DV = REPO / "dv"
BUILD = REPO / "build"
UNIT_DIR = DV / "unit"
TOP_TEST_DIR = DV / "tests"
TOP_FILELIST = REPO / "rtl" / "lyr_rnic_tx.f"
TOP_MODULE = "lyr_rnic_tx"
KNOWN_ISSUES = DV / "known_issues.txt"

# -----------------------------------------------------------------------------
# Simulator settings
# -----------------------------------------------------------------------------

SIMULATOR = "verilator"
BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
TIMESCALE = ("1ns", "1ps")
DEFAULT_SEED = 1
DEFAULT_TIMEOUT = 1800

# An assertion in the design stops the simulator and fails every test left in the module.
# Those tests are run again in a fresh simulator, at most this many times per module.
RESTARTS = 3
STOPPED = "simulation ended prematurely"

# Test modules that run longest, started first
LONG_MODULES = ("test_acks", "test_reads", "test_random", "test_perf", "test_responses", "test_aligner")


@dataclass
class Target:
    kind: str
    name: str
    toplevel: str
    sources: list
    parameters: dict = field(default_factory=dict)
    defines: dict = field(default_factory=dict)
    modules: list = field(default_factory=list)
    build_dir: Path = BUILD

    @property
    def label(self):
        return f"{self.kind}/{self.name}"


@dataclass
class Outcome:
    test_id: str
    status: str
    message: str = ""
    seconds: float = 0.0


# -----------------------------------------------------------------------------
# Test module inspection
# -----------------------------------------------------------------------------


def module_settings(path):
    tree = ast.parse(path.read_text(), filename=str(path))
    settings = {}
    for node in tree.body:
        if isinstance(node, ast.Assign) and len(node.targets) == 1:
            target = node.targets[0]
            if isinstance(target, ast.Name) and target.id in (
                "TOPLEVEL",
                "SOURCES",
                "PARAMETERS",
                "DEFINES",
                "SIM_SEEDS",
            ):
                settings[target.id] = ast.literal_eval(node.value)
    return settings


def is_cocotb_test(decorator):
    if isinstance(decorator, ast.Call):
        decorator = decorator.func
    return (
        isinstance(decorator, ast.Attribute)
        and decorator.attr == "test"
        and isinstance(decorator.value, ast.Name)
        and decorator.value.id == "cocotb"
    )


def declared_tests(path):
    tree = ast.parse(path.read_text(), filename=str(path))
    names = []
    for node in tree.body:
        if isinstance(node, ast.AsyncFunctionDef):
            if any(is_cocotb_test(d) for d in node.decorator_list):
                names.append(node.name)
    return names


def read_filelist(path):
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            sources.append(line)
    return sources


# -----------------------------------------------------------------------------
# Known issues
# -----------------------------------------------------------------------------


def load_known_issues():
    issues = {}
    if not KNOWN_ISSUES.is_file():
        return issues
    for line in KNOWN_ISSUES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        issues[pattern] = reason.strip()
    return issues


def known_reason(test_id, issues):
    for pattern, reason in issues.items():
        if fnmatch.fnmatchcase(test_id, pattern):
            return reason or "listed"
    return None


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------


def unit_target(name):
    path = UNIT_DIR / name / f"test_{name}.py"
    if not path.is_file():
        raise SystemExit(f"error: no unit test {path.relative_to(REPO)}")
    settings = module_settings(path)
    for key in ("TOPLEVEL", "SOURCES"):
        if key not in settings:
            raise SystemExit(f"error: {path.relative_to(REPO)} does not define {key}")
    return Target(
        kind="unit",
        name=name,
        toplevel=settings["TOPLEVEL"],
        sources=list(settings["SOURCES"]),
        parameters=dict(settings.get("PARAMETERS", {})),
        defines=dict(settings.get("DEFINES", {})),
        modules=[path] + sorted(path.parent.glob(f"test_{name}_*.py")),
        build_dir=BUILD / f"unit_{name}",
    )


def all_units():
    if not UNIT_DIR.is_dir():
        return []
    return sorted(
        entry.name
        for entry in UNIT_DIR.iterdir()
        if (entry / f"test_{entry.name}.py").is_file()
    )


def top_target(module_names):
    available = sorted(TOP_TEST_DIR.glob("test_*.py")) if TOP_TEST_DIR.is_dir() else []
    if module_names:
        wanted = []
        for name in module_names:
            stem = Path(name).stem
            path = TOP_TEST_DIR / f"{stem}.py"
            if not path.is_file():
                raise SystemExit(f"error: no top test {path.relative_to(REPO)}")
            wanted.append(path)
    else:
        wanted = available
    return Target(
        kind="top",
        name=TOP_MODULE,
        toplevel=TOP_MODULE,
        sources=read_filelist(TOP_FILELIST),
        modules=wanted,
        build_dir=BUILD / "top",
    )


# -----------------------------------------------------------------------------
# Jobs, run in worker processes
# -----------------------------------------------------------------------------


def make_runner():
    from cocotb_tools.runner import get_runner

    return get_runner(SIMULATOR)


def build_job(target, options):
    started = time.monotonic()
    log_file = target.build_dir / "build.log"
    target.build_dir.mkdir(parents=True, exist_ok=True)
    args = BUILD_ARGS + (COVERAGE_ARGS if options["coverage"] else [])
    try:
        make_runner().build(
            sources=[REPO / source for source in target.sources],
            hdl_toplevel=target.toplevel,
            parameters=target.parameters,
            defines=target.defines,
            build_args=args,
            build_dir=target.build_dir,
            timescale=TIMESCALE,
            waves=options["waves"],
            always=True,
            log_file=log_file,
        )
    except BaseException as error:
        detail = f"{type(error).__name__}: {error}"
        return False, f"{detail} (log {log_file.relative_to(REPO)})", time.monotonic() - started
    return True, "", time.monotonic() - started


def test_job(target, module_path, options):
    # A module that names SIM_SEEDS runs once on each of them in place of the run's seed, so that
    # its tests start from several random initial states
    seeds = module_settings(module_path).get("SIM_SEEDS")
    if seeds and "seed_dir" not in options:
        outcomes = []
        for seed in seeds:
            for outcome in test_job(target, module_path, dict(options, seed=seed, seed_dir=f"seed_{seed}")):
                outcome.test_id += f"[seed {seed}]"
                outcomes.append(outcome)
        return outcomes

    started = time.monotonic()
    module = module_path.stem
    test_dir = target.build_dir / module
    if target.kind == "unit" and module == f"test_{target.name}":
        test_dir = target.build_dir
    if "seed_dir" in options:
        test_dir = test_dir / options["seed_dir"]
    test_dir.mkdir(parents=True, exist_ok=True)
    sys.path[:] = [str(module_path.parent), str(DV)] + [
        entry for entry in sys.path if not entry.startswith(str(DV))
    ]

    # The simulator never exits on its own if a test hangs without a timer
    os.environ["SIM_CMD_PREFIX"] = f"timeout --signal=KILL {options['timeout']}"

    prefix = f"unit/{target.name}::" if target.kind == "unit" else f"tests/{module}::"
    outcomes = []
    names = None
    for attempt in range(RESTARTS + 1):
        suffix = f"_{attempt}" if attempt else ""
        results = test_dir / f"results{suffix}.xml"
        log_file = test_dir / f"sim{suffix}.log"
        sim_error = simulate(target, module, test_dir, results, log_file, names, options)
        elapsed = time.monotonic() - started
        found = parse_results(results, prefix, module_path, options["testcase"] if names is None else names)
        log_name = log_file.relative_to(REPO)
        stop = first_error(log_file)
        culprit = next((k for k, o in enumerate(found) if o.status == "fail" and STOPPED in o.message), None)
        if sim_error and culprit is not None:
            found[culprit].message = f"{stop or sim_error} (log {log_name})"
            outcomes.extend(found[:culprit + 1])
            names = [o.test_id[len(prefix):] for o in found[culprit + 1:]]
            if names:
                continue
            break
        outcomes.extend(found)
        if not found or sim_error:
            message = sim_error or "no results file"
            if stop:
                message += f", {stop}"
            outcomes.append(Outcome(f"{prefix}<simulation>", "fail", f"{message} (log {log_name})", elapsed))
        break
    else:
        for name in names:
            outcomes.append(Outcome(f"{prefix}{name}", "fail", "did not run, the simulator stopped too often"))
    return outcomes


def simulate(target, module, test_dir, results, log_file, names, options):
    """One simulator run of a test module, or of the named tests of it. Returns an error text."""
    seed = options["seed"]
    extra_env = {"PYTHONDONTWRITEBYTECODE": "1"}
    if options["full"]:
        extra_env["LYR_TEST_SIZE"] = "full"
    selection = {"testcase": options["testcase"]}
    if names is not None:
        selection = {"test_filter": r"\.(" + "|".join(re.escape(name) for name in names) + r")(/.*)?$"}
    if results.is_file():
        results.unlink()
    try:
        make_runner().test(
            test_module=module,
            hdl_toplevel=target.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=target.build_dir,
            test_dir=test_dir,
            results_xml=str(results),
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env=extra_env,
            waves=options["waves"],
            log_file=log_file,
            **selection,
        )
    except SystemExit as error:
        return f"simulator exit code {error.code}"
    except BaseException as error:
        return f"{type(error).__name__}: {error}"
    return ""


def first_error(log_file):
    """The first simulator error line of a log, such as a failed assertion."""
    if not log_file.is_file():
        return ""
    with open(log_file, errors="replace") as handle:
        for line in handle:
            if "%Error" in line or "%Fatal" in line:
                return line.strip()[:200]
    return ""


def parse_results(results, prefix, module_path, wanted):
    outcomes = []
    seen = set()
    if results.is_file():
        try:
            root = ElementTree.parse(results).getroot()
        except ElementTree.ParseError as error:
            return [Outcome(f"{prefix}<results>", "fail", f"unreadable results: {error}")]
        for case in root.iter("testcase"):
            name = case.get("name", "")
            test_id = f"{prefix}{name}"
            seen.update((name, name.split("/")[0]))
            seconds = float(case.get("time", 0) or 0)
            failure = case.find("failure")
            if failure is None:
                failure = case.find("error")
            if failure is not None:
                message = (failure.get("message") or failure.text or "").strip()
                outcomes.append(Outcome(test_id, "fail", message.splitlines()[0] if message else "", seconds))
            elif case.find("skipped") is not None:
                outcomes.append(Outcome(test_id, "skip", "", seconds))
            else:
                outcomes.append(Outcome(test_id, "pass", "", seconds))

    # Tests that never reported, because the simulation stopped early. A name given with -k
    # may be a pattern, so it is not checked.
    if outcomes and not isinstance(wanted, str):
        for name in declared_tests(module_path) if wanted is None else wanted:
            if name not in seen:
                outcomes.append(Outcome(f"{prefix}{name}", "fail", "did not run"))
    return outcomes


# -----------------------------------------------------------------------------
# Scheduling
# -----------------------------------------------------------------------------


def select_modules(targets, testcase):
    # A module without any of the named tests would report no results and fail
    names = [name.strip() for name in testcase.split(",") if name.strip()]
    for target in targets:
        chosen = [
            path for path in target.modules
            if any(test.endswith(name) for test in declared_tests(path) for name in names)
        ]
        if chosen:
            target.modules = chosen


def run_targets(targets, options):
    context = multiprocessing.get_context("fork")
    outcomes = []
    with ProcessPoolExecutor(max_workers=options["jobs"], mp_context=context) as pool:
        pending = {}
        waiting = []
        for target in targets:
            if not target.modules:
                print(f"NOTE  {target.label}: no test modules")
            elif target.kind == "top" or not any(other.kind == "top" for other in targets):
                pending[pool.submit(build_job, target, options)] = ("build", target, None)
            else:
                waiting.append(target)

        # Unit builds start once the top-level build is done, because that build is on the
        # critical path and takes four times as long when it shares the machine with them
        while pending:
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                step, target, module_path = pending.pop(future)
                try:
                    result = future.result()
                except BaseException:
                    result = None
                    error_text = traceback.format_exc().strip().splitlines()[-1]
                if step == "build":
                    if result is None:
                        ok, message, seconds = False, error_text, 0.0
                    else:
                        ok, message, seconds = result
                    if ok:
                        print(f"BUILT {target.label} ({seconds:.0f} s)", flush=True)
                    else:
                        print(f"FAIL  {target.label} build: {message}", flush=True)
                        outcomes.append(Outcome(f"{target.label}::<build>", "fail", message, seconds))
                    modules = target.modules if ok else []

                    # long test modules, then the unit builds, then the rest
                    for path in modules:
                        if path.stem in LONG_MODULES:
                            pending[pool.submit(test_job, target, path, options)] = ("test", target, path)
                    if target.kind == "top":
                        for other in waiting:
                            pending[pool.submit(build_job, other, options)] = ("build", other, None)
                        waiting = []
                    for path in modules:
                        if path.stem not in LONG_MODULES:
                            pending[pool.submit(test_job, target, path, options)] = ("test", target, path)
                else:
                    if result is None:
                        result = [Outcome(f"{target.label}/{module_path.stem}::<simulation>", "fail", error_text)]
                    for outcome in result:
                        report_outcome(target, outcome)
                    outcomes.extend(result)
    return outcomes


def report_outcome(target, outcome):
    tag = {"pass": "PASS ", "fail": "FAIL ", "skip": "SKIP "}[outcome.status]
    text = f"{tag} {outcome.test_id} ({outcome.seconds:.1f} s)"
    if outcome.message:
        text += f": {outcome.message}"
    print(text, flush=True)


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------


def summarize(outcomes):
    issues = load_known_issues()
    passed = failed = skipped = 0
    known = []
    unexpected = []
    fixed = []
    for outcome in outcomes:
        reason = known_reason(outcome.test_id, issues)
        if outcome.status == "pass":
            passed += 1
            if reason:
                fixed.append(outcome)
        elif outcome.status == "skip":
            skipped += 1
        elif reason and not outcome.test_id.endswith("<build>"):
            known.append((outcome, reason))
        else:
            failed += 1
            unexpected.append(outcome)

    print()
    for outcome in fixed:
        print(f"note: {outcome.test_id} passes but is listed as a known issue")
    for outcome, reason in known:
        print(f"known failure: {outcome.test_id} ({reason})")
    for outcome in unexpected:
        print(f"failed: {outcome.test_id}: {outcome.message}")
    if known:
        print(f"{len(known)} known failures")
    if skipped:
        print(f"{skipped} skipped")
    print(f"{passed} passed, {failed} failed")
    return failed


# -----------------------------------------------------------------------------
# Wait figures
# -----------------------------------------------------------------------------

# the line that the top-level environment logs at the end of each test
WAIT_FIGURES = re.compile(r"wait figures of (.+?): ack path count max (\d+) cycles, job wait max (\d+) cycles")
WAIT_TIES_SHOWN = 4


def report_wait_figures(target, outcomes, since):
    """The longest ACK path count and job wait over the simulator logs written since the run began,
    with the tests that reached them. Returns 1 if no test logged them."""
    figures = {}
    for log_file in sorted(target.build_dir.rglob("sim*.log")):
        if log_file.stat().st_mtime < since:
            continue
        folders = log_file.relative_to(target.build_dir).parts[:-1]
        if not folders:
            continue
        suffix = "".join(f"[seed {folder[5:]}]" for folder in folders[1:] if folder.startswith("seed_"))
        for match in WAIT_FIGURES.finditer(log_file.read_text(errors="replace")):
            figures[f"tests/{folders[0]}::{match[1]}{suffix}"] = (int(match[2]), int(match[3]))

    print()
    if not figures:
        print("wait figures: no test logged them")
        return 1
    print(f"wait figures over {len(figures)} tests:")
    for column, label in enumerate(("ACK path count", "job wait")):
        longest = max(values[column] for values in figures.values())
        reached = [test_id for test_id, values in figures.items() if values[column] == longest]
        more = f" and {len(reached) - WAIT_TIES_SHOWN} more" if len(reached) > WAIT_TIES_SHOWN else ""
        print(f"  {label:<16} max {longest:>4} cycles  {', '.join(reached[:WAIT_TIES_SHOWN])}{more}")

    # tests that build no environment, or whose simulation stopped, log no figures
    missing = [o.test_id for o in outcomes if o.test_id.startswith("tests/") and "::<" not in o.test_id
               and o.status != "skip" and o.test_id not in figures]
    if missing:
        print(f"  not measured in {len(missing)} tests: {', '.join(missing)}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Build and run the cocotb tests.")
    parser.add_argument("scope", choices=("unit", "top", "all"))
    parser.add_argument("names", nargs="*", help="unit names, or top-level test modules")
    parser.add_argument("-j", "--jobs", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds per simulation")
    parser.add_argument("-k", "--testcase", help="comma-separated test names to run")
    parser.add_argument("--waves", action="store_true")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--full", action="store_true", help="run long tests at full size")
    parser.add_argument("--wait-figures", action="store_true",
                        help="print the longest ACK path count and job wait of the top-level tests")
    arguments = parser.parse_args()
    started = time.time()

    if arguments.seed <= 0:
        parser.error("the seed must be positive")
    if arguments.wait_figures and arguments.scope == "unit":
        parser.error("--wait-figures needs the top-level tests")

    targets = []
    if arguments.scope == "unit":
        if not arguments.names:
            parser.error("name at least one unit")
        targets = [unit_target(name) for name in arguments.names]
    elif arguments.scope == "top":
        targets = [top_target(arguments.names)]
    else:
        if arguments.names:
            parser.error("'all' takes no names")
        targets = [top_target([])] + [unit_target(name) for name in all_units()]

    # coverage builds differ from the plain ones, so they keep their own folders
    if arguments.coverage:
        for target in targets:
            target.build_dir = BUILD / "coverage" / target.build_dir.name

    options = {
        "jobs": max(1, arguments.jobs),
        "seed": arguments.seed,
        "timeout": arguments.timeout,
        "testcase": arguments.testcase,
        "waves": arguments.waves,
        "coverage": arguments.coverage,
        "full": arguments.full,
    }
    if arguments.testcase:
        select_modules(targets, arguments.testcase)
    outcomes = run_targets(targets, options)
    if not outcomes:
        print("no test ran")
        print("0 passed, 1 failed")
        return 1
    failed = summarize(outcomes)
    if arguments.wait_figures:
        failed += report_wait_figures(targets[0], outcomes, started)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
