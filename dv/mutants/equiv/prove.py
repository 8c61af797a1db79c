#!/usr/bin/env python3
"""Prove surviving planted faults equivalent with eqy, and check that each proof rejects its controls."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
from run_mutants import apply  # noqa: E402

WORK = ROOT / "build" / "mutants-equiv"


def table(path):
    lines = [l for l in path.read_text().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def run(name, proof, row, jobs):
    work = WORK / name
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    if not apply(work / "gate", row):
        return "LINE GONE"

    config = (HERE / f"{proof}.eqy").read_text()
    config = config.replace("{gold}", str(ROOT)).replace("{gate}", str(work / "gate"))
    config = config.replace("{equiv}", str(HERE))
    (work / "proof.eqy").write_text(config)

    # ABC hangs with a long TMPDIR
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-d", "run", "-j", str(jobs)], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            env={**os.environ, "TMPDIR": "/tmp"})
    (work / "eqy.log").write_text(result.stdout)
    proved = "Successfully proved designs equivalent" in result.stdout
    failed = "Failed to prove equivalence" in result.stdout
    if result.returncode == 0 and proved and not failed:
        return "EQUIVALENT"
    if failed and "partitions not equivalent" in result.stdout:
        return "NOT EQUIVALENT"
    return "UNDECIDED"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="proofs and controls to run (all by default)")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    mutants = {row["id"]: row for row in table(HERE.parent / "mutants.tsv")}
    proofs = sorted(p.stem for p in HERE.glob("*.eqy"))
    controls = table(HERE / "controls.tsv")
    chosen = set(args.ids) or set(proofs)
    # A proof always runs with its controls
    chosen |= {c["id"] for c in controls if c["proof"] in chosen}

    bad = 0
    for proof in proofs:
        if proof in chosen:
            state = run(proof, proof, mutants[proof], args.jobs)
            ok = state == "EQUIVALENT"
            bad += not ok
            print(f"{'PASS' if ok else 'FAIL'} {proof} {state}  {mutants[proof]['file']}")
    for control in controls:
        if control["id"] in chosen:
            state = run(control["id"], control["proof"], control, args.jobs)
            ok = state == "NOT EQUIVALENT"
            bad += not ok
            print(f"{'PASS' if ok else 'FAIL'} {control['id']} {state} (control of {control['proof']})"
                  f"  {control['file']}")
    print(f"{bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
