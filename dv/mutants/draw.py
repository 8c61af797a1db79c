#!/usr/bin/env python3
"""Draw RTL lines with shuf and pick one fault for each from a fixed operator list.

Rows are only ever appended to mutants.tsv; an existing row is never redrawn.
"""

import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
UNITS = ["frontend", "decim", "track", "acq", "ctrl", "holdover", "meas", "output"]
# The telemetry demodulator; rtl/tlm_top holds only wiring
TLM_UNITS = ["tlm_front", "tlm_sync", "tlm_demod", "tlm_output", "tlm_ctrl"]

# Fixed operator list, tried in this order
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (">>>", ">>"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|start|done|busy|count|enable|_en\b|flag|lock|owner|mode|"
    r"load|flush|phase_q|select|last|full|empty|clear|commit|timeout|pending|active|first")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|typedef|import|input|output|logic|module|"
                  r"endmodule|assign\s+\w+\s*=\s*'0|\$)")

HEADER = ("# Deliberate test bugs. Each row is one planted fault, applied to a copy of the\n"
          "# design and run against the named test, which must fail on it. The product\n"
          "# never contains these changes.\n"
          "id\tunit\tclass\tfile\tline\told\tnew\tbench\ttest\n")


def generated(path):
    head = path.read_text().splitlines()[:3]
    return any("generated" in line.lower() for line in head)


def candidates():
    rows = []
    for unit in UNITS + TLM_UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if generated(path):
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//", 1)[0]
                if not code.strip() or SKIP.match(code):
                    continue
                if "assert" in code or "MBT_" in code or "rst_ni" in code:
                    continue
                ops = [op for op in OPERATORS if op[0] in code]
                if not ops:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((unit, kind, path.relative_to(ROOT).as_posix(), number, text, ops))
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes '{seed}' | head -c 65536"],
                            stdout=subprocess.PIPE, check=True).stdout
    src = ROOT / "build" / "shuf_seed"
    src.parent.mkdir(exist_ok=True)
    src.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={src}"],
                         input="\n".join(lines) + "\n", stdout=subprocess.PIPE, text=True,
                         check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=3, help="control lines per unit")
    parser.add_argument("--data", type=int, default=3, help="data lines per unit")
    parser.add_argument("--seed", default="mbt-mutants-1")
    parser.add_argument("--units", nargs="*", default=UNITS, choices=UNITS + TLM_UNITS)
    parser.add_argument("--first-id", type=int,
                        help="number of the first new row, above every id the table ever held")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines of the units and write nothing")
    opts = parser.parse_args()

    bench_of = {}
    for line in Path(__file__).with_name("units.tsv").read_text().splitlines():
        if line and not line.startswith("#"):
            unit, bench, test = line.split("\t")
            bench_of[unit] = (bench, test)

    existing = []
    if TABLE.exists():
        existing = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")][1:]
    taken = {(r.split("\t")[3], r.split("\t")[5]) for r in existing}

    pool = [c for c in candidates() if c[0] in opts.units and (c[2], c[4].strip()) not in taken]
    if opts.list:
        for unit, kind, path, number, text, _ in pool:
            print(f"{unit}\t{kind}\t{path}:{number}\t{text.strip()}")
        return
    rows = list(existing)
    next_id = 1 + max([int(r.split("\t")[0][1:]) for r in existing] or [0])
    # A row that left the table keeps its id, so a draw after it starts above it
    if opts.first_id is not None:
        if opts.first_id < next_id:
            raise SystemExit(f"--first-id {opts.first_id} is below M{next_id:02d}")
        next_id = opts.first_id
    for unit, kind, count in [(u, k, n) for u in opts.units
                              for k, n in (("control", opts.control), ("data", opts.data))]:
        keyed = {f"{c[2]}:{c[3]}": c for c in pool if c[0] == unit and c[1] == kind}
        for key in shuf(sorted(keyed), count, f"{opts.seed}-{unit}-{kind}"):
            unit, _, path, number, text, ops = keyed[key]
            old, new = ops[number % len(ops)]
            mutated = text.replace(old, new, 1)
            bench, test = bench_of[unit]
            rows.append("\t".join([f"M{next_id:02d}", unit, kind, path, str(number),
                                   text.strip(), mutated.strip(), bench, test]))
            next_id += 1
    TABLE.write_text(HEADER + "\n".join(rows) + "\n")
    print(f"{len(rows)} rows in {TABLE.name}")


if __name__ == "__main__":
    main()
