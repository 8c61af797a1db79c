#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points over the given benches."""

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


def main(benches):
    build_root = Path(os.environ.get("MBT_BUILD", ROOT / "build")).resolve()
    run = subprocess.run([sys.executable, str(ROOT / "dv" / "run.py"), "--coverage"] + benches)
    tests_ok = run.returncode == 0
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

    passed = failed = 0
    print(f"{'unit':10s} {'lines':>19s} {'branches':>19s}")
    for unit in sorted(units, key=lambda u: (u == "design", u)):
        hit, total, bhit, btotal = units[unit]
        ok = percent(hit, total) >= GOAL and percent(bhit, btotal) >= GOAL
        passed += ok
        failed += not ok
        print(f"{unit:10s} {hit:6d}/{total:<6d} {percent(hit, total):5.1f}% "
              f"{bhit:6d}/{btotal:<6d} {percent(bhit, btotal):5.1f}%  "
              f"{'meets' if ok else 'below'} {GOAL:.0f}%")

    points = cover_points(data)
    if not points:
        print("no cover point was found in the coverage data")
        failed += 1
    for name in sorted(points):
        hit = points[name] > 0
        passed += hit
        failed += not hit
        print(f"cover point {name:40s} {'hit' if hit else 'MISSED'} ({points[name]})")

    if not tests_ok:
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
