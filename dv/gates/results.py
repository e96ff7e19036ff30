#!/usr/bin/env python3
# =============================================================================
# results.py : verdict of a cocotb results file
# =============================================================================

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: results.py RESULTS_XML TEST_NAME")
    results, wanted = Path(sys.argv[1]), sys.argv[2]
    if not results.is_file():
        raise SystemExit(f"gates: {wanted}: no results file, the simulation did not start or stopped early")

    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = False
    for case in cases:
        seconds = float(case.get("time", 0) or 0)
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None:
            message = (problem.get("message") or problem.text or "").strip().splitlines()
            print(f"FAIL  {case.get('name')} ({seconds:.0f} s): {message[0] if message else ''}")
            failed = True
        elif case.find("skipped") is not None:
            print(f"SKIP  {case.get('name')}")
            failed = True
        else:
            print(f"PASS  {case.get('name')} ({seconds:.0f} s)")

    # the filter matched nothing, or the test never reported
    if not any(case.get("name") == wanted for case in cases):
        print(f"FAIL  {wanted}: not in {results}")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
