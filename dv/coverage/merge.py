#!/usr/bin/env python3
# =============================================================================
# merge.py
# Coverage merge, figures and cover point report
# =============================================================================

import json
import re
import subprocess
import sys
from pathlib import Path

DV_DIR = Path(__file__).resolve().parents[1]
REPO = DV_DIR.parent
sys.path.insert(0, str(DV_DIR))

import test_top  # noqa: E402

DATA = REPO / "build" / "cov" / "data"
MANIFEST = DATA / "manifest.json"
WORK = REPO / "build" / "cov" / "merge"
TEST_PLAN = REPO / "doc" / "test_plan.rst"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_INSTANCE = ".u_cov."

FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01']*)")
SUMMARY = re.compile(r"^\s*(line|branch|user)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")


# =============================================================================
# Coverage data files
# =============================================================================
def data_files():
    """Data files of the passing test cases, reasons the data is incomplete, and notes."""
    if not MANIFEST.exists():
        return [], [f"no manifest {MANIFEST.relative_to(REPO)}, dv/coverage/collect.py did not finish"], []
    records = json.loads(MANIFEST.read_text())
    files, problems, notes = [], [], []

    ran = {record["name"] for record in records if record["suite"] == "top"}
    for module, testcase, seed in test_top.CASES:
        name = f"{module}.{testcase}.s{seed}"
        if name not in ran:
            problems.append(f"top-level case {name} did not run")
    for unit in sorted(path.name for path in (DV_DIR / "unit").iterdir() if path.is_dir()):
        if not any(record["suite"] == "unit" and record["name"].startswith(f"dv/unit/{unit}/") for record in records):
            problems.append(f"no test of dv/unit/{unit} ran")

    for record in records:
        if record["passed"]:
            if not record["data"]:
                problems.append(f"{record['name']} passed without a data file")
            for name in record["data"]:
                path = DATA / name
                if path.exists():
                    files.append(path)
                else:
                    problems.append(f"{record['name']}: data file {path.relative_to(REPO)} missing")
        elif record["known_issue"]:
            notes.append(f"{record['name']} failed, a known issue, and is not merged ({record['known_issue']})")
        else:
            problems.append(f"{record['name']} failed on the coverage build: {record['reason'][:160]}")
    return files, problems, notes


def read_points(path):
    """Points of one file as (fields, count), fields in file order."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if line.startswith("#") or not line.strip():
            continue
        if not line.startswith("C '") or "' " not in line:
            raise SystemExit(f"coverage: unparsed line {number} of {path}")
        key, count = line[3:].rsplit("' ", 1)
        points.append((dict(FIELD.findall(key)), int(count)))
    return points


def base_module(page):
    # Parameterized copies (snd_fifo__W46) share their source points
    kind, _, module = page.partition("/")
    return kind, module.split("__")[0]


def normalize(fields):
    """Source path relative to the repository and hierarchy reduced to the module."""
    fields = dict(fields)
    source = fields.get("f", "")
    if source.startswith(str(REPO) + "/"):
        source = source[len(str(REPO)) + 1:]
    fields["f"] = source
    kind, module = base_module(fields.get("page", ""))
    fields["page"] = f"{kind}/{module}"
    hierarchy = fields.get("h", "")
    for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hierarchy = hierarchy.replace(mangled, plain)
    if fields.get("t") == "user":
        scope = hierarchy.split(COVER_INSTANCE, 1)[1] if COVER_INSTANCE in hierarchy else hierarchy.split(".")[-1]
        fields["h"] = f"{module}.{scope}"
    else:
        fields["h"] = module
    return fields


def write_points(path, points):
    lines = ["# SystemC::Coverage-3"]
    for fields, count in points:
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        lines.append(f"C '{key}' {count}")
    path.write_text("\n".join(lines) + "\n")


def summary(path):
    result = subprocess.run(["verilator_coverage", str(path)], check=True, stdout=subprocess.PIPE, text=True)
    figures = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures:
            raise SystemExit(f"coverage: no {kind} figure in the verilator_coverage summary of {path}")
    return figures


def shipped_sources():
    return set(test_top._file_list_sources(REPO, "rtl/snd_rc.f"))


def plan_points():
    if not TEST_PLAN.exists():
        raise SystemExit(f"coverage: test plan {TEST_PLAN.relative_to(REPO)} not found")
    # Names with a letter inside brackets stand for a family of points
    names = re.findall(r"``([a-z_]+_cov\.[A-Za-z0-9_.\[\]]+)``", TEST_PLAN.read_text())
    return sorted({name for name in names if not re.search(r"\[[^\]]*[A-Za-z][^\]]*\]", name)})


def percent(figure):
    return f"{figure[0]:5.1f} % ({figure[1]}/{figure[2]})"


# =============================================================================
# Report
# =============================================================================
def main():
    files, failed, notes = data_files()
    for note in notes:
        print(f"coverage: {note}")
    if not files:
        print("\n".join(f"coverage: {reason}" for reason in failed))
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    normalized_dir = WORK / "normalized"
    normalized_dir.mkdir(exist_ok=True)
    for stale in normalized_dir.glob("*.dat"):
        stale.unlink()
    for index, path in enumerate(files):
        write_points(normalized_dir / f"{index:04d}.dat", [(normalize(fields), count)
                                                            for fields, count in read_points(path)])

    merged = WORK / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + sorted(str(path) for path in
                                                                         normalized_dir.glob("*.dat")),
                   check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # Line and branch figures of the shipped RTL
    sources = shipped_sources()
    rtl_points = [(fields, count) for fields, count in points
                  if fields.get("t") in ("line", "branch") and fields.get("f") in sources]
    rtl_data = WORK / "rtl.dat"
    write_points(rtl_data, rtl_points)
    total = summary(rtl_data)

    print(f"coverage: {len(files)} data files merged into {merged.relative_to(REPO)}")
    print("")
    print("Per source (line, branch):")
    per_source = WORK / "per_source"
    per_source.mkdir(exist_ok=True)
    for source in sorted(sources):
        subset = [(fields, count) for fields, count in rtl_points if fields["f"] == source]
        if not subset:
            print(f"  {source:<40} no line or branch points")
            continue
        path = per_source / (source.replace("/", "_") + ".dat")
        write_points(path, subset)
        figures = summary(path)
        print(f"  {source:<40} line {percent(figures['line'])}  branch {percent(figures['branch'])}")

    # Cover points
    print("")
    print("Cover points (hits):")
    user = {}
    for fields, count in points:
        if fields.get("t") == "user":
            user[fields["h"]] = user.get(fields["h"], 0) + count
    for name in sorted(user):
        mark = "" if user[name] else "   MISSED"
        print(f"  {name:<60} {user[name]:>10}{mark}")
    missed = sorted(name for name, count in user.items() if count == 0)
    for name in missed:
        failed.append(f"cover point {name} not hit")
    for name in plan_points():
        if name not in user:
            failed.append(f"cover point {name} of the test plan not in the coverage data")
    if not user:
        failed.append("no cover points in the coverage data")

    print("")
    line_ok = total["line"][0] >= LINE_TARGET
    branch_ok = total["branch"][0] >= BRANCH_TARGET
    print(f"line   {percent(total['line'])}  target {LINE_TARGET:.0f} %  {'met' if line_ok else 'MISSED'}")
    print(f"branch {percent(total['branch'])}  target {BRANCH_TARGET:.0f} %  {'met' if branch_ok else 'MISSED'}")
    print(f"cover  {len(user) - len(missed)} of {len(user)} points hit")
    if not line_ok:
        failed.append(f"line coverage {total['line'][0]:.1f} % under {LINE_TARGET:.0f} %")
    if not branch_ok:
        failed.append(f"branch coverage {total['branch'][0]:.1f} % under {BRANCH_TARGET:.0f} %")

    if failed:
        print("")
        for reason in failed:
            print(f"coverage: FAIL {reason}")
        return 1
    print("coverage: targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
