#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points over the given benches."""

import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GOAL = 90.0
COVER_POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


def exclusions():
    """Lines excluded from coverage, each with its reason (file, line, reason)."""
    table = Path(__file__).with_name("coverage_exclusions.tsv")
    result = set()
    if table.exists():
        for line in table.read_text().splitlines():
            if line and not line.startswith("#"):
                path, number, reason = line.split("\t", 2)
                if not reason.strip():
                    sys.exit(f"coverage exclusion without a reason: {path}:{number}")
                result.add((path, int(number)))
    return result


def known_shortfalls():
    """Units and cover points known to miss, each with its reason; listed as known issues."""
    table = Path(__file__).with_name("coverage_known.tsv")
    result = {}
    if table.exists():
        for line in table.read_text().splitlines():
            if line and not line.startswith("#"):
                name, reason = line.split("\t", 1)
                if not reason.strip():
                    sys.exit(f"known coverage shortfall without a reason: {name}")
                result[name] = reason
    return result


def cover_points(data):
    """Hit counts of the SVA cover points named cp_*, summed over every run."""
    hits = defaultdict(int)
    for path in data:
        for line in path.read_text(errors="replace").splitlines():
            match = COVER_POINT.match(line)
            if not match or "v_user" not in match["key"]:
                continue
            fields = dict(part.split("\x02", 1) for part in match["key"].split("\x01") if "\x02" in part)
            name = fields.get("o", "")
            if name.startswith("cp_"):
                hits[name] += int(match["count"])
    return hits


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def earlier_run(build_root, benches):
    """Result of an instrumented run of these benches on this clean commit, if there was one."""
    record = build_root / "coverage_run.json"
    if not record.exists():
        return None
    run = json.loads(record.read_text())
    head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip()
    dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip() != ""
    if run["dirty"] or dirty or run["head"] != head or run["benches"] != sorted(benches):
        return None
    return run


def main(benches):
    build_root = Path(os.environ.get("MBT_BUILD", ROOT / "build")).resolve()
    run = earlier_run(build_root, benches)
    if run:
        # make test runs the benches instrumented, so its data is used as it stands
        print(f"coverage of the instrumented test run at {run['head'][:12]}: "
              f"{run['passed']} passed, {run['failed']} failed")
        tests_ok = run["failed"] == 0
    else:
        result = subprocess.run([sys.executable, str(ROOT / "dv" / "run.py"), "--coverage"]
                                + benches)
        tests_ok = result.returncode == 0
    if not tests_ok:
        print("some tests failed under coverage; the figures below still count their runs")

    data = []
    for bench in benches:
        data += sorted((build_root / f"{bench}_cov").glob("*/coverage.dat"))
    if not data:
        print("no coverage data was written")
        print("0 passed, 1 failed")
        return 1

    info = build_root / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data],
                   check=True)

    skip = exclusions()
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            path = Path(text[3:]).resolve()
            current = path.relative_to(ROOT).as_posix() if ROOT in path.parents else None
        elif current and current.startswith("rtl/") and text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            if (current, int(number)) not in skip:
                lines[current][int(number)] = max(lines[current].get(int(number), 0), int(hits))
        elif current and current.startswith("rtl/") and text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            if (current, int(number)) not in skip:
                key = (int(number), block, branch)
                taken = 0 if hits == "-" else int(hits)
                branches[current][key] = max(branches[current].get(key, 0), taken)

    units = defaultdict(lambda: [0, 0, 0, 0])
    for path in set(lines) | set(branches):
        for unit in (path.split("/")[1], "design"):
            units[unit][0] += sum(1 for h in lines[path].values() if h)
            units[unit][1] += len(lines[path])
            units[unit][2] += sum(1 for h in branches[path].values() if h)
            units[unit][3] += len(branches[path])

    known = known_shortfalls()
    passed = failed = listed = 0
    print(f"{'unit':10s} {'lines':>19s} {'branches':>19s}")
    for unit in sorted(units, key=lambda u: (u == "design", u)):
        hit, total, bhit, btotal = units[unit]
        ok = percent(hit, total) >= GOAL and percent(bhit, btotal) >= GOAL
        state = f"meets {GOAL:.0f}%" if ok else f"below {GOAL:.0f}%"
        if ok:
            passed += 1
        elif unit in known:
            listed += 1
            state += f" (known issue: {known[unit]})"
        else:
            failed += 1
        print(f"{unit:10s} {hit:6d}/{total:<6d} {percent(hit, total):5.1f}% "
              f"{bhit:6d}/{btotal:<6d} {percent(bhit, btotal):5.1f}%  {state}")

    points = cover_points(data)
    if not points:
        print("no cover point was found in the coverage data")
        failed += 1
    for name in sorted(points):
        state = f"hit ({points[name]})"
        if points[name]:
            passed += 1
        elif name in known:
            listed += 1
            state = f"MISSED (known issue: {known[name]})"
        else:
            failed += 1
            state = "MISSED"
        print(f"cover point {name:40s} {state}")
    if listed:
        print(f"{listed} shortfalls are listed as known issues in the README")

    if not tests_ok:
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
