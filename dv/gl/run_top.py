#!/usr/bin/env python3
"""Run one test of the top-level bench on the gate-level netlist."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FAIL_PATTERN = re.compile(r"^(%Error|%Fatal|ERROR|FATAL)", re.MULTILINE)


def read_test(name):
    for line in (ROOT / "dv" / "top" / "tests.list").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == "known-fail":
            words = words[1:]
        if words and words[0] == name:
            return int(words[1]), words[2:]
    raise SystemExit(f"run_top: no test {name} in dv/top/tests.list")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("simulator", nargs=argparse.REMAINDER,
                        help="the simulator command, after --")
    options = parser.parse_args()
    simulator = [word for word in options.simulator if word != "--"]
    if not simulator:
        raise SystemExit("run_top: no simulator command")

    seed, plusargs = read_test(options.test)
    out = Path(options.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    args = ["--test", options.test, "--seed", str(seed), "--out", str(out)]
    bench = ROOT / "dv" / "top"

    # Stimulus and expected values from the model
    result = subprocess.run([sys.executable, str(bench / "stim.py")] + args, cwd=out,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "stim.log").write_text(result.stdout)
    if result.returncode != 0:
        print(f"FAIL {options.test}: stimulus generator exit {result.returncode}")
        return 1

    plus = [f"+test={options.test}", f"+seed={seed}", f"+out={out}"] + plusargs
    command = [word.replace("{seed}", str(seed)) for word in simulator]
    result = subprocess.run(command + plus, cwd=out, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    (out / "sim.log").write_text(result.stdout)
    if result.returncode != 0:
        print(f"FAIL {options.test}: simulator exit {result.returncode}")
        return 1
    if FAIL_PATTERN.search(result.stdout) or "TEST PASSED" not in result.stdout:
        print(f"FAIL {options.test}: error or no TEST PASSED line in {out / 'sim.log'}")
        return 1

    checker = bench / "check.py"
    if checker.exists():
        result = subprocess.run([sys.executable, str(checker)] + args, cwd=out,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        (out / "check.log").write_text(result.stdout)
        if result.returncode != 0:
            print(f"FAIL {options.test}: checker exit {result.returncode}")
            return 1
    print(f"PASS {options.test}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
