#!/usr/bin/env python3
# =============================================================================
# run_gates.py
# Gate-level reset and main-path runs in Icarus
# =============================================================================

import argparse
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

GATE_DIR = Path(__file__).resolve().parent
DV_DIR = GATE_DIR.parent
REPO = DV_DIR.parent
TOPLEVEL = "snd_rc_top"
CLOCK_PS = 12500
TESTCASE = "gate_main_path"
SIM_TIMEOUT_S = 7200

# The PDK cell models carry specify blocks that Icarus does not support, so
# timing is left out and only the function is simulated.
ICARUS_FLAGS = ["-g2012", "-gno-specify", "-DFUNCTIONAL"]


def fail(message):
    print(f"gates: FAILED: {message}", flush=True)
    sys.exit(1)


# =============================================================================
# Model sources
# =============================================================================
def model_sources(macros):
    pdk = os.environ.get("PDK_ROOT")
    if not pdk:
        fail("PDK_ROOT is not set")
    cells = Path(pdk) / "ihp-sg13g2" / "libs.ref" / "sg13g2_stdcell" / "verilog"
    sram = Path(pdk) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
    sources = [cells / "sg13g2_stdcell.v", cells / "sg13g2_udp.v"]
    sources += [sram / "RM_IHPSG13_2P_core_behavioral_ideal.v", sram / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"]
    sources += [sram / f"{macro}.v" for macro in macros]
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        fail("missing model files: " + ", ".join(missing))
    return sources


def timed(command, log, timeout):
    started = time.monotonic()
    with open(log, "w") as handle:
        try:
            process = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout, cwd=REPO)
        except subprocess.TimeoutExpired:
            fail(f"{command[0]} exceeded {timeout} s, see {log}")
    return process.returncode, time.monotonic() - started


# =============================================================================
# Reset from X
# =============================================================================
def xcheck(netlist, sources, build):
    binary = build / "xcheck.vvp"
    command = ["iverilog", *ICARUS_FLAGS, "-s", "snd_gate_xcheck_tb", "-o", str(binary),
               str(REPO / "rtl" / "pkg" / "snd_pkg.sv"), str(netlist), *map(str, sources),
               str(GATE_DIR / "snd_gate_xcheck_tb.sv")]
    code, compile_s = timed(command, build / "xcheck_compile.log", SIM_TIMEOUT_S)
    if code != 0:
        fail(f"X check does not compile, see {build / 'xcheck_compile.log'}")
    log = build / "xcheck.log"
    code, run_s = timed(["vvp", "-n", str(binary)], log, SIM_TIMEOUT_S)
    text = log.read_text(errors="replace")
    report = text[text.find("Reset held"):] if "Reset held" in text else text[-4000:]
    print(report.rstrip())
    print(f"X check: compile {compile_s:.0f} s, run {run_s:.0f} s", flush=True)
    return code == 0 and "xcheck: PASSED" in text and "FAIL" not in text


# =============================================================================
# Main-path cocotb test
# =============================================================================
def main_path(netlist, sources, build, seed):
    from cocotb_tools.runner import get_runner

    sys.path[:0] = [str(GATE_DIR), str(DV_DIR)]
    runner = get_runner("icarus")
    started = time.monotonic()
    runner.build(
        sources=[netlist, *sources, GATE_DIR / "snd_gate_sram_watch.sv", GATE_DIR / "snd_gate_sram_monitor.sv"],
        hdl_toplevel=TOPLEVEL,
        build_args=[*ICARUS_FLAGS[1:], "-s", "snd_gate_sram_monitor"],
        build_dir=build / "main",
        timescale=("1ns", "1ps"),
        always=True,
        log_file=build / "main_compile.log",
    )
    compile_s = time.monotonic() - started
    results = build / "main" / "results.xml"
    results.unlink(missing_ok=True)
    started = time.monotonic()
    runner.test(
        test_module="test_gate",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=TESTCASE,
        seed=seed,
        build_dir=build / "main",
        test_dir=build / "main",
        results_xml=str(results),
        log_file=build / "main.log",
    )
    run_s = time.monotonic() - started
    print(f"main path: compile {compile_s:.0f} s, run {run_s:.0f} s", flush=True)
    if not results.exists():
        print("main path: no results file")
        return False
    cases = [case for case in ElementTree.parse(results).getroot().iter("testcase") if case.get("name") == TESTCASE]
    if len(cases) != 1:
        print(f"main path: expected one result for {TESTCASE}, found {len(cases)}")
        return False
    bad = [child for child in cases[0] if child.tag in ("failure", "error", "skipped")]
    if bad:
        print(f"main path: {bad[0].tag}: {bad[0].get('message', '')}")
        return False
    monitor = [line for line in (build / "main.log").read_text(errors="replace").splitlines()
               if line.startswith("SRAM ")]
    print("\n".join(monitor))
    summary = [line for line in monitor if "RAMs watched" in line]
    if len(summary) != 1:
        print("main path: no SRAM monitor summary")
        return False
    simulated = {item.get("name"): item.get("value") for item in cases[0].iter("property")}.get("sim_time_duration")
    cycles = int(float(simulated) * 1000) // CLOCK_PS if simulated else 0
    print(f"main path: {TESTCASE} seed {seed} passed, {cycles} cycles simulated")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--macros", required=True, help="space-separated SRAM macro names")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", choices=("xcheck", "main"))
    arguments = parser.parse_args()

    netlist = Path(arguments.netlist).resolve()
    if not netlist.is_file():
        fail(f"no netlist at {netlist}")
    build = Path(arguments.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    macros = arguments.macros.split()
    if not macros:
        fail("no SRAM macro named")
    sources = model_sources(macros)

    passed = {}
    if arguments.only in (None, "xcheck"):
        passed["X check"] = xcheck(netlist, sources, build)
    if arguments.only in (None, "main"):
        passed["main path"] = main_path(netlist, sources, build, arguments.seed)
    for name, result in passed.items():
        print(f"{name}: {'PASSED' if result else 'FAILED'}")
    if not all(passed.values()):
        fail(", ".join(name for name, result in passed.items() if not result))
    print("gates: PASSED")


if __name__ == "__main__":
    main()
