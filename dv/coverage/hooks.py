# =============================================================================
# hooks.py
# Coverage build and data file hooks of the cocotb runner
# =============================================================================

import json
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

DV_DIR = Path(__file__).resolve().parents[1]
REPO = DV_DIR.parent
BUILD = REPO / "build"
COV_BUILD = BUILD / "cov"
DATA = COV_BUILD / "data"
FAILED = DATA / "failed"
UNIT_LOG = DATA / "units.jsonl"
EXCLUDE = DV_DIR / "coverage" / "exclude.vlt"

BUILD_ARGS = ["--coverage-line", "--coverage-user", str(EXCLUDE)]

# Data files of this process, and of the unit test running now
WRITTEN = []
CURRENT = []


# =============================================================================
# Paths
# =============================================================================
def cov_path(path):
    """A build folder of the plain flow, moved under build/cov."""
    path = Path(path).resolve()
    if path.is_relative_to(COV_BUILD):
        return path
    if path.is_relative_to(BUILD):
        return COV_BUILD / path.relative_to(BUILD)
    return COV_BUILD / "outside" / path.name


def label(hdl_toplevel, test_module, testcase, seed):
    parts = [hdl_toplevel, str(test_module).replace(",", "+")]
    if testcase:
        parts.append(testcase if isinstance(testcase, str) else "+".join(testcase))
    if seed is not None:
        parts.append(f"s{seed}")
    return ".".join(parts)


def data_file(name):
    return DATA / f"{name}.dat"


def cover_sources(sources):
    """The cover module beside every bound checker of a unit source list."""
    added = []
    for source in sources:
        path = Path(source)
        if path.name.endswith("_chk.sv") and path.resolve().is_relative_to(REPO / "rtl"):
            cover = path.with_name(path.name[: -len("_chk.sv")] + "_cov.sv")
            if cover.exists() and cover not in sources:
                added.append(cover)
    return added


# =============================================================================
# Runner methods
# =============================================================================
_build = cocotb_runner.Verilator.build
_test = cocotb_runner.Verilator.test


def build(self, *args, **kwargs):
    if args:
        raise TypeError("coverage hooks take runner.build arguments by keyword only")
    kwargs["build_dir"] = cov_path(kwargs.get("build_dir", "sim_build"))
    build_args = list(kwargs.get("build_args", []))
    kwargs["build_args"] = build_args + [arg for arg in BUILD_ARGS if arg not in build_args]
    for key in ("sources", "verilog_sources"):
        if kwargs.get(key):
            kwargs[key] = list(kwargs[key]) + cover_sources(kwargs[key])
    return _build(self, **kwargs)


def test(self, *args, **kwargs):
    if args:
        raise TypeError("coverage hooks take runner.test arguments by keyword only")
    kwargs["build_dir"] = cov_path(kwargs.get("build_dir", "sim_build"))

    # One data file per simulation, named after its test
    name = label(kwargs["hdl_toplevel"], kwargs["test_module"], kwargs.get("testcase"), kwargs.get("seed"))
    taken = {path.stem for path in WRITTEN}
    base, index = name, 1
    while name in taken:
        index += 1
        name = f"{base}.{index}"
    path = data_file(name)
    DATA.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)
    kwargs["plusargs"] = list(kwargs.get("plusargs", [])) + [f"+verilator+coverage+file+{path}"]
    # Per-instance data keeps the points of a generate loop apart
    kwargs["test_args"] = list(kwargs.get("test_args", [])) + ["--coverage-per-instance"]
    WRITTEN.append(path)
    CURRENT.append(path)
    result = _test(self, **kwargs)

    # The simulation main writes the file in its exit callback
    if not path.exists():
        raise RuntimeError(f"coverage: simulation left no data file {path}")
    return result


cocotb_runner.Verilator.build = build
cocotb_runner.Verilator.test = test


# =============================================================================
# Pytest plugin (unit testbenches)
# =============================================================================
def pytest_runtest_setup(item):
    CURRENT.clear()


def pytest_runtest_logreport(report):
    """Data files of every unit test, those of a failing one set apart and not merged."""
    if report.when != "call":
        return
    if report.failed:
        FAILED.mkdir(parents=True, exist_ok=True)
        for path in CURRENT:
            if path.exists():
                path.rename(FAILED / path.name)
    record = {"nodeid": report.nodeid, "passed": report.passed,
              "data": [path.name for path in CURRENT if path.exists()]}
    with UNIT_LOG.open("a") as log:
        log.write(json.dumps(record) + "\n")
