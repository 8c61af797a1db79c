#!/usr/bin/env python3
"""Prove a planted fault equivalent to the original module with eqy."""

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def prove(row, top, work):
    work.mkdir(parents=True, exist_ok=True)
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if source[index].strip() != row["old"]:
        return False, "line gone"
    indent = source[index][: len(source[index]) - len(source[index].lstrip())]
    (work / "gold.sv").write_text("".join(source))
    source[index] = indent + row["new"] + "\n"
    (work / "gate.sv").write_text("".join(source))
    read = (f"read_slang -D SYNTHESIS -I {ROOT}/rtl/common {ROOT}/rtl/common/mbt_pkg.sv "
            "{name} --top " + top + f"\nprep -top {top}\n")
    (work / "proof.eqy").write_text(
        "[gold]\n" + read.format(name="gold.sv") + "\n[gate]\n" + read.format(name="gate.sv")
        + "\n[strategy simple]\nuse sat\ndepth 10\n")
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-d", "run"], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (work / "proof.log").write_text(result.stdout)
    return result.returncode == 0 and "DONE (PASS" in result.stdout, "eqy"


if __name__ == "__main__":
    mutant, top = sys.argv[1], sys.argv[2]
    table = (Path(__file__).with_name("mutants.tsv")).read_text().splitlines()
    rows = [l for l in table if l and not l.startswith("#")]
    header = rows[0].split("\t")
    row = next(dict(zip(header, l.split("\t"))) for l in rows[1:] if l.startswith(mutant + "\t"))
    ok, how = prove(row, top, ROOT / "build" / "equivalence" / mutant)
    print(f"{mutant}: {'proved equivalent' if ok else 'not proved'} ({how})")
    sys.exit(0 if ok else 1)
