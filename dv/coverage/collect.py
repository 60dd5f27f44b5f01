#!/usr/bin/env python3
# =============================================================================
# collect.py
# Unit and top-level suites on the coverage build
# =============================================================================

import argparse
import hashlib
import json
import os
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COV_DIR = Path(__file__).resolve().parent
DV_DIR = COV_DIR.parent
REPO = DV_DIR.parent
sys.path.insert(0, str(DV_DIR))
sys.path.insert(0, str(COV_DIR))

import hooks  # noqa: E402
import test_top  # noqa: E402

COV_F = "rtl/snd_rc_cov.f"
TOP_BUILD = hooks.COV_BUILD / "dv"
MANIFEST = hooks.DATA / "manifest.json"
DURATIONS = hooks.COV_BUILD / "durations.json"
# The coverage build runs slower than the plain one
TIMEOUT_S = 3 * test_top.SIM_TIMEOUT_S


# =============================================================================
# Top-level harness on the coverage build
# =============================================================================
def configure_top():
    if test_top.NO_CHECKERS:
        raise SystemExit("coverage: the coverage run keeps the bound checkers, unset SND_NO_CHK")
    test_top.BUILD = TOP_BUILD
    test_top.FILE_LISTS = test_top.FILE_LISTS + [COV_F]
    test_top.BUILD_ARGS = test_top.BUILD_ARGS + ["-f", COV_F] + hooks.BUILD_ARGS

    # The build stamp does not see the exclusion file, so a changed one drops the stamp
    digest = hashlib.sha256(hooks.EXCLUDE.read_bytes()).hexdigest()
    mark = TOP_BUILD / "exclude.sha256"
    if not mark.exists() or mark.read_text() != digest:
        (TOP_BUILD / "build.stamp").unlink(missing_ok=True)
        TOP_BUILD.mkdir(parents=True, exist_ok=True)
        mark.write_text(digest)


def case_id(case):
    return f"{case[0]}.{case[1]}.s{case[2]}"


def top_data(case):
    module, testcase, seed = case
    return hooks.data_file(hooks.label(test_top.TOPLEVEL, f"tests.{module}", testcase, seed))


def run_top_case(case):
    started = time.monotonic()
    try:
        subprocess.run(
            [sys.executable, str(Path(__file__)), "--sim", *map(str, case)],
            cwd=REPO,
            env={key: value for key, value in os.environ.items() if not key.startswith("PYTEST_")},
            stdout=subprocess.DEVNULL,
            stderr=subprocess.DEVNULL,
            timeout=TIMEOUT_S,
        )
        passed, reason = test_top.verdict(*case)
    except subprocess.TimeoutExpired:
        passed, reason = False, f"simulation exceeded {TIMEOUT_S} s"
    elapsed = time.monotonic() - started

    data = top_data(case)
    if passed and not data.exists():
        passed, reason = False, f"no data file {data.relative_to(REPO)}"
    if not passed and data.exists():
        hooks.FAILED.mkdir(parents=True, exist_ok=True)
        data.rename(hooks.FAILED / data.name)
    return {
        "suite": "top",
        "name": case_id(case),
        "passed": passed,
        "reason": reason,
        "known_issue": test_top.KNOWN_ISSUES.get(case_id(case), ""),
        "data": [data.name] if passed else [],
        "seconds": round(elapsed, 1),
    }


def run_top(jobs):
    configure_top()
    test_top.build()
    previous = json.loads(DURATIONS.read_text()) if DURATIONS.exists() else {}
    # Longest first, by the last run
    cases = sorted(test_top.CASES, key=lambda case: -previous.get(case_id(case), 0))
    with ThreadPoolExecutor(max_workers=jobs) as executor:
        records = list(executor.map(run_top_case, cases))
    DURATIONS.write_text(json.dumps({record["name"]: record["seconds"] for record in records}, indent=1))
    return records


# =============================================================================
# Unit testbenches
# =============================================================================
def start_units():
    log = open(hooks.COV_BUILD / "unit.log", "w")
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join([str(COV_DIR)] + [path for path in [env.get("PYTHONPATH")] if path])
    process = subprocess.Popen(
        [sys.executable, "-m", "pytest", "-q", "-p", "hooks", "-p", "no:cacheprovider",
         f"--junitxml={hooks.COV_BUILD / 'unit.xml'}", "dv/unit"],
        cwd=REPO,
        env=env,
        stdout=log,
        stderr=subprocess.STDOUT,
    )
    return process, log


def unit_records(process, log):
    code = process.wait()
    log.close()
    path = hooks.COV_BUILD / "unit.xml"
    if code not in (0, 1) or not path.exists():
        return [{"suite": "unit", "name": "dv/unit", "passed": False, "known_issue": "",
                 "reason": f"pytest ended with code {code}, see build/cov/unit.log", "data": []}]
    records = []
    written = {record["nodeid"]: record for record in map(json.loads, hooks.UNIT_LOG.read_text().splitlines())} \
        if hooks.UNIT_LOG.exists() else {}
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        name = f"{case.get('classname', '').replace('.', '/')}.py::{case.get('name')}"
        problems = [child for child in case if child.tag in ("failure", "error", "skipped")]
        record = written.get(name, {})
        records.append({
            "suite": "unit",
            "name": name,
            "passed": not problems,
            "reason": (problems[0].get("message", "") or problems[0].tag)[:200] if problems else "",
            "known_issue": "",
            "data": record.get("data", []) if not problems else [],
        })
    return records


# =============================================================================
# Entry
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", nargs=3, metavar=("MODULE", "TESTCASE", "SEED"))
    parser.add_argument("--build", action="store_true", help="only build the top-level coverage model")
    # SND_COV_JOBS, or the top-level harness's count (SND_JOBS or every usable core)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("SND_COV_JOBS") or test_top._jobs()))
    arguments = parser.parse_args()

    if arguments.build:
        configure_top()
        test_top.build()
        return 0
    if arguments.sim:
        configure_top()
        module, testcase, seed = arguments.sim
        test_top.simulate(module, testcase, int(seed))
        return 0

    shutil.rmtree(hooks.DATA, ignore_errors=True)
    hooks.DATA.mkdir(parents=True)
    started = time.monotonic()
    process, log = start_units()
    records = run_top(arguments.jobs)
    records += unit_records(process, log)
    MANIFEST.write_text(json.dumps(records, indent=1))

    failed = [record for record in records if not record["passed"]]
    print(f"coverage: {len(records) - len(failed)} of {len(records)} test cases passed on the coverage build "
          f"in {time.monotonic() - started:.0f} s with {arguments.jobs} jobs")
    for record in failed:
        kind = "known issue" if record["known_issue"] else "FAILED"
        print(f"  {kind:<12} {record['name']}: {record['reason'][:160]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
