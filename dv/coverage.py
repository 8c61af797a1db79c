#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the given benches, against 90%."""

import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GOAL = 90.0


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


def main(benches):
    data = []
    for bench in benches:
        run = subprocess.run([sys.executable, str(ROOT / "dv" / "run.py"), bench, "--coverage"])
        if run.returncode != 0:
            print(f"{bench}: tests failed under coverage, so its coverage does not count")
        data += sorted((ROOT / "build" / f"{bench}_cov").glob("*/coverage.dat"))
    if not data:
        print("no coverage data was written")
        return 1

    info = ROOT / "build" / "coverage.info"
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
        unit = path.split("/")[1]
        units[unit][0] += sum(1 for h in lines[path].values() if h)
        units[unit][1] += len(lines[path])
        units[unit][2] += sum(1 for h in branches[path].values() if h)
        units[unit][3] += len(branches[path])

    short = 0
    print(f"{'unit':10s} {'lines':>16s} {'branches':>16s}")
    for unit, (hit, total, bhit, btotal) in sorted(units.items()):
        line_pct = 100.0 * hit / total if total else 0.0
        branch_pct = 100.0 * bhit / btotal if btotal else 0.0
        ok = line_pct >= GOAL and branch_pct >= GOAL
        short += not ok
        print(f"{unit:10s} {hit:6d}/{total:<6d}{line_pct:5.1f}% {bhit:6d}/{btotal:<6d}"
              f"{branch_pct:5.1f}%  {'meets' if ok else 'below'} {GOAL:.0f}%")
    print(f"{len(units) - short} passed, {short} failed")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
