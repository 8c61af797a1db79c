#!/usr/bin/env python3
"""Runs a bench test on the Python model of the demodulator in place of the simulator."""

import argparse
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))
from mbt_model import tlm_bench  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    args = ["--test", opts.test, "--seed", str(opts.seed), "--out", str(out)]
    if subprocess.run([sys.executable, str(HERE / "stim.py")] + args).returncode:
        return 1
    start = time.time()
    cfg = tlm_bench.read_settings(out / "settings.txt")
    samples = [tuple(int(w) for w in line.split()) for line in (out / "samples.txt").read_text().splitlines()]
    tlm_bench.Bench(cfg, out).run(samples, tlm_bench.read_events(out / "events.txt"), cfg.get("phase_every", 64))
    print(f"model run: {len(samples)} samples in {time.time() - start:.0f} s")
    return subprocess.run([sys.executable, str(HERE / "check.py")] + args).returncode


if __name__ == "__main__":
    sys.exit(main())
