#!/usr/bin/env python3
"""Build benches side by side and run their tests from dv/<bench>/tests.list in one pool."""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FAIL_PATTERN = re.compile(r"^(\[\d+\] )?(%Error|%Fatal|ERROR|FATAL)", re.MULTILINE)
WATCHDOG = re.compile(r"^\+watchdog=(\d+)$")


def read_tests(bench):
    tests = []
    for line in (ROOT / "dv" / bench / "tests.list").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        marks = set()
        while words[0] in ("known-fail", "long"):
            marks.add(words.pop(0))
        tests.append({
            "bench": bench,
            "name": words[0],
            "seed": int(words[1]),
            "plusargs": words[2:],
            "known_fail": "known-fail" in marks,
            "long": "long" in marks,
        })
    return tests


def weight(test):
    # Longest first, so the pool ends on short tests
    for word in test["plusargs"]:
        match = WATCHDOG.match(word)
        if match:
            return int(match.group(1))
    return 0


def verilator_build(bench, build_dir, coverage, threads, quick):
    obj = build_dir / "obj"
    # Sources are named relative to the bench, so that a copy of the tree
    # compiles to the same C++. The coverage report needs absolute names.
    bench_f = ROOT / "dv" / bench / "bench.f" if coverage else "bench.f"
    cmd = [
        "verilator", "--binary", "--timing", "--assert",
        "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "-j", str(threads),
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--top-module", f"tb_{bench}",
        "-F", str(bench_f),
        "-Mdir", str(obj), "-o", "Vtb",
    ]
    # One object per generated file, whatever the number of jobs, so that a
    # change to the design misses the compiler cache only where it lands
    cmd += ["--output-groups", "0"]
    if shutil.which("ccache"):
        cmd += ["-MAKEFLAGS", "OBJCACHE=ccache"]
    # Whole-program optimization, so that the runtime's assertion switch, which
    # every assertion and cover point calls each time it is evaluated, is inlined.
    # The link is not cached, so a quick build goes without it.
    if not quick:
        cmd += ["-MAKEFLAGS", "OPT_FAST='-O2 -flto' OPT_GLOBAL='-O2 -flto'",
                "-LDFLAGS", f"-flto={threads}"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    return cmd, [str(obj / "Vtb")]


def external_build(bench, build_dir):
    # The simulator commands come from the make include that selects it.
    fields = {"top": f"tb_{bench}", "bench_f": str(ROOT / "dv" / bench / "bench.f"),
              "build": str(build_dir), "seed": "{seed}"}
    build = shlex.split(os.environ["MBT_SIM_BUILD"].format(**fields))
    run = shlex.split(os.environ["MBT_SIM_RUN"].format(**fields))
    return build, run


def build(bench, build_dir, coverage, threads, quick):
    build_dir.mkdir(parents=True, exist_ok=True)
    if "MBT_SIM_BUILD" in os.environ and not coverage:
        build_cmd, run_cmd = external_build(bench, build_dir)
    else:
        build_cmd, run_cmd = verilator_build(bench, build_dir, coverage, threads, quick)
    # The cache serves files compiled with a precompiled header only with this sloppiness
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(build_dir.parent / "ccache"))
    env.setdefault("CCACHE_SLOPPINESS",
                   "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    start = time.time()
    result = subprocess.run(build_cmd, cwd=ROOT / "dv" / bench, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, env=env)
    (build_dir / "build.log").write_text(result.stdout)
    ok = result.returncode == 0
    if not ok:
        print(result.stdout[-4000:])
        print(f"{bench}: build failed")
    else:
        print(f"{bench}: built in {time.time() - start:.0f} s", flush=True)
    return bench, ok, run_cmd


def run_test(test, run_cmd, build_dir, timeout, coverage, background):
    bench_dir = ROOT / "dv" / test["bench"]
    out = build_dir / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    log = out / "sim.log"
    args = ["--test", test["name"], "--seed", str(test["seed"]), "--out", str(out)]
    start = time.time()

    def step(cmd):
        if background:
            cmd = ["nice", "-n", "10"] + cmd
        return subprocess.run(cmd, cwd=out, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)

    try:
        stim = bench_dir / "stim.py"
        if stim.exists():
            result = step([sys.executable, str(stim)] + args)
            (out / "stim.log").write_text(result.stdout)
            if result.returncode != 0:
                return test, False, "stimulus generator failed", time.time() - start
        plus = [f"+test={test['name']}", f"+seed={test['seed']}", f"+out={out}"]
        plus += [f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2"]
        if coverage:
            plus.append(f"+verilator+coverage+file+{out / 'coverage.dat'}")
        sim = [word.replace("{seed}", str(test["seed"])) for word in run_cmd]
        result = step(sim + plus + test["plusargs"])
        log.write_text(result.stdout)
        if result.returncode != 0:
            return test, False, f"simulator exit {result.returncode}", time.time() - start
        if FAIL_PATTERN.search(result.stdout):
            return test, False, "error in log", time.time() - start
        if "TEST PASSED" not in result.stdout:
            return test, False, "no TEST PASSED line", time.time() - start
        check = bench_dir / "check.py"
        if check.exists():
            result = step([sys.executable, str(check)] + args)
            (out / "check.log").write_text(result.stdout)
            if result.returncode != 0:
                return test, False, "checker failed", time.time() - start
    except subprocess.TimeoutExpired:
        return test, False, f"wall-clock limit of {timeout} s", time.time() - start
    return test, True, "", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="+")
    parser.add_argument("--test", action="append", help="run only these tests")
    # Each test has a cycle watchdog; the wall-clock limit only catches a hung simulator
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--builds", type=int, default=3, help="benches built at once")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--build-only", action="store_true", help="build the benches, run no test")
    parser.add_argument("--quick-build", action="store_true",
                        help="compile for build time, for benches that run one short test")
    parser.add_argument("--long", action="store_true",
                        help="run only the tests marked long, which make test leaves out")
    opts = parser.parse_args()

    # MBT_BUILD moves the build folders, so that several benches or copies can build side by side
    build_root = Path(os.environ.get("MBT_BUILD", ROOT / "build")).resolve()
    suffix = "_cov" if opts.coverage else ""
    build_dirs = {bench: build_root / (bench + suffix) for bench in opts.benches}

    tests = [t for bench in opts.benches for t in read_tests(bench)]
    if opts.test:
        tests = [t for t in tests if t["name"] in opts.test]
        if not tests:
            print(f"no test named {opts.test} in {' '.join(opts.benches)}")
            return 1
    else:
        # Tests marked long run in make test-long, outside CI
        left_out = [t for t in tests if t["long"] != opts.long]
        tests = [t for t in tests if t["long"] == opts.long]
        if opts.long and not tests:
            print(f"no test marked long in {' '.join(opts.benches)}")
            return 1
        if left_out and not opts.long:
            print(f"{len(left_out)} tests marked long are left to make test-long")
    wanted = {t["bench"] for t in tests}
    if opts.build_only:
        wanted, tests = set(opts.benches), []

    # The top bench takes longest to compile, so it starts first; each build may
    # use every core, because the others spend much of their time in one-thread steps
    threads = max(1, opts.jobs)
    order = sorted(wanted, key=lambda b: (b != "top", b))
    failed = passed = known = 0

    # A bench's tests join the queue as soon as it is built, and a free job
    # takes the longest test waiting. Tests started while a bench is still
    # compiling run at a lower priority, because the top build is on the
    # critical path.
    builds = concurrent.futures.ThreadPoolExecutor(max_workers=opts.builds)
    runs = concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs)
    pending = {builds.submit(build, b, build_dirs[b], opts.coverage, threads, opts.quick_build): b
               for b in order}
    waiting = []
    running = {}
    while pending or waiting or running:
        while waiting and len(running) < opts.jobs:
            test, run_cmd = waiting.pop(0)
            job = runs.submit(run_test, test, run_cmd, build_dirs[test["bench"]], opts.timeout,
                              opts.coverage, bool(pending))
            running[job] = test
        done, _ = concurrent.futures.wait(set(pending) | set(running),
                                          return_when=concurrent.futures.FIRST_COMPLETED)
        for job in done:
            if job in pending:
                del pending[job]
                bench, ok, run_cmd = job.result()
                for test in (t for t in tests if t["bench"] == bench):
                    if ok:
                        waiting.append((test, run_cmd))
                    else:
                        failed += 1
                        print(f"{'FAIL (bench did not build)':40s} {bench}/{test['name']}")
                if not ok and opts.build_only:
                    failed += 1
                waiting.sort(key=lambda item: weight(item[0]), reverse=True)
                continue
            test, ok, why, seconds = job.result()
            del running[job]
            name = f"{test['bench']}/{test['name']}"
            if test["known_fail"]:
                known += 1
                state = "KNOWN-FAIL, passes now" if ok else f"KNOWN-FAIL ({why})"
            elif ok:
                passed += 1
                state = "PASS"
            else:
                failed += 1
                state = f"FAIL ({why})"
            print(f"{state:40s} {name} [{seconds:.0f} s]", flush=True)
    builds.shutdown()
    runs.shutdown()
    if known:
        print(f"{known} known-fail tests ran; they are listed as known issues in the README")
    if opts.coverage and not opts.test and not opts.long and not opts.build_only:
        # Lets make coverage take this run's data instead of running every test again
        head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                              text=True).stdout.strip()
        dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"], cwd=ROOT,
                               capture_output=True, text=True).stdout.strip() != ""
        (build_root / "coverage_run.json").write_text(json.dumps(
            {"benches": sorted(opts.benches), "passed": passed, "failed": failed,
             "head": head, "dirty": dirty}))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
