#!/usr/bin/env python3
"""Apply each planted fault of mutants.tsv to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).parent
WORK = ROOT / "build" / "mutants"
# Every copy compiles through one cache, so a fault recompiles only the C++ it changes
CACHE_ENV = dict(os.environ, CCACHE_DIR=str(ROOT / "build" / "ccache"))


def enabled_units():
    text = (HERE / "enabled.txt").read_text().splitlines()
    return {line.split("#", 1)[0].strip() for line in text} - {""}


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        index = number
    else:
        # The line moved: take it only where it is unique
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row, jobs):
    start = time.time()
    row, state, cpu = run_copy(row, jobs)
    return row, state, time.time() - start, cpu


def run_measured(cmd, cwd, env):
    """Run a command and return its output, its exit code and the CPU seconds of its tree."""
    process = subprocess.Popen(cmd, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
    output = process.stdout.read()
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return subprocess.CompletedProcess(cmd, process.returncode, output), \
        usage.ru_utime + usage.ru_stime


def run_faulty(row, work, jobs=2):
    """Copy the tree, apply the row and run its test; None if the line is gone."""
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
    if not apply(copy, row):
        return copy, None, 0.0
    select = [] if row["test"] == "*" else ["--test", row["test"]]
    result, cpu = run_measured([sys.executable, str(copy / "dv" / "run.py"), row["bench"]]
                               + select + ["--jobs", str(jobs), "--timeout", "600",
                                           "--quick-build"], copy, CACHE_ENV)
    (copy / "result.log").write_text(result.stdout)
    return copy, result, cpu


def run_copy(row, jobs):
    _, result, cpu = run_faulty(row, WORK, jobs)
    if result is None:
        return row, "LINE GONE", cpu
    if "build failed" in result.stdout:
        return row, "DOES NOT BUILD", cpu
    if "wall-clock limit" in result.stdout:
        return row, "SURVIVED (wall-clock limit, no kill)", cpu
    if result.returncode != 0:
        return row, "KILLED", cpu
    return row, "SURVIVED", cpu


def read_table(path):
    lines = [l for l in path.read_text().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def fill_cache(benches):
    if shutil.which("ccache") and benches:
        # The unmodified benches fill the cache before the faulty copies build
        env = dict(CACHE_ENV, MBT_BUILD=str(WORK / "base"))
        result = subprocess.run([sys.executable, str(ROOT / "dv" / "run.py"), "--build-only",
                                 "--quick-build"] + benches, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        print(result.stdout, end="")
    else:
        print("no compiler cache: every faulty copy is built from scratch")


def run_assertion_fault(row):
    """A row counts only when its test fails with the named assertion's own message."""
    start = time.time()
    copy, result, _ = run_faulty(row, WORK.with_name("mutants_assert"))
    if result is None:
        return row, "LINE GONE", time.time() - start
    if "build failed" in result.stdout:
        return row, "DOES NOT BUILD", time.time() - start
    if "wall-clock limit" in result.stdout:
        return row, "NOT FIRED (wall-clock limit)", time.time() - start
    if result.returncode == 0:
        return row, "NOT FIRED (test passed)", time.time() - start
    message = f"assertion {row['assertion']} failed"
    build = Path(os.environ.get("MBT_BUILD", copy / "build"))
    logs = sorted(build.glob(f"{row['bench']}/*/sim.log"))
    fired = [log.parent.name for log in logs if message in log.read_text(errors="replace")]
    if not fired:
        others = sorted({line.strip() for log in logs for line in log.read_text(errors="replace")
                         .splitlines() if "assertion " in line and " failed" in line})
        seen = f": {others[0]}" if others else ""
        return row, f"NOT FIRED (test failed otherwise{seen})", time.time() - start
    return row, f"FIRED in {', '.join(fired)}", time.time() - start


def assertion_faults(table, only):
    rows = read_table(table)
    if only:
        wanted = set(only.split(","))
        unknown = wanted - {r["id"] for r in rows}
        if unknown:
            print(f"no row {', '.join(sorted(unknown))} in {table.name}")
            return 1
        rows = [r for r in rows if r["id"] in wanted]
    print(f"{len(rows)} assertion faults from {table.name}")
    fill_cache(sorted({r["bench"] for r in rows}))
    with concurrent.futures.ThreadPoolExecutor(max_workers=4) as pool:
        results = list(pool.map(run_assertion_fault, rows))
    bad = 0
    for row, state, seconds in results:
        if not state.startswith("FIRED"):
            bad += 1
        print(f"{row['id']} {row['assertion']:26s} {state}  {row['file']}:{row['line']}  "
              f"{row['test']} [{seconds:.0f} s]")
    print(f"{len(results) - bad} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", help="rows to run, for example M25,M26, enabled or not")
    parser.add_argument("--units", help="units whose rows run, for example tlm_front,tlm_ctrl, "
                        "enabled or not")
    parser.add_argument("--copies", type=int, default=4, help="faulty copies run at once")
    parser.add_argument("--sim-jobs", type=int, default=2, help="tests run at once in each copy")
    parser.add_argument("--assertion-faults", action="store_true",
                        help="run assertion_faults.tsv, whose rows must each fire their assertion")
    opts = parser.parse_args()
    if opts.assertion_faults:
        return assertion_faults(HERE / "assertion_faults.tsv", opts.only)

    lines = [l for l in (HERE / "mutants.tsv").read_text().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:]]
    units = enabled_units()
    chosen = [r for r in rows if r["unit"] in units]
    proof_ids = []
    if opts.only and opts.units:
        print("give either --only or --units")
        return 1
    if opts.units:
        wanted_units = set(opts.units.split(","))
        unknown = wanted_units - {r["unit"] for r in rows}
        if unknown:
            print(f"no rows of {', '.join(sorted(unknown))} in mutants.tsv")
            return 1
        opts.only = ",".join(r["id"] for r in rows if r["unit"] in wanted_units)
    if opts.only:
        wanted = set(opts.only.split(","))
        unknown = wanted - {r["id"] for r in rows}
        if unknown:
            print(f"no row {', '.join(sorted(unknown))} in mutants.tsv")
            return 1
        chosen = [r for r in rows if r["id"] in wanted]
        proof_ids = sorted(wanted & {p.stem for p in (HERE / "equiv").glob("*.eqy")})
    waived = {}
    waiver_file = HERE / "waivers.tsv"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line and not line.startswith("#"):
                mutant, reason = line.split("\t", 1)
                waived[mutant] = reason
    # The equivalence proofs run beside the simulations; a survivor counts as
    # equivalent only if its proof passed in this run
    # A selection runs only its own proofs, each with its controls
    proofs = None
    if proof_ids or not opts.only:
        proofs = subprocess.Popen([sys.executable, str(HERE / "equiv" / "prove.py")] + proof_ids,
                                  cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True)
    if opts.only:
        print(f"{len(chosen)} of {len(rows)} planted faults selected")
    else:
        print(f"{len(chosen)} of {len(rows)} planted faults belong to units whose own tests pass")
    fill_cache(sorted({r["bench"] for r in chosen}))
    bad = 0
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.copies) as pool:
        results = list(pool.map(lambda row: run(row, opts.sim_jobs), chosen))
    proved = set()
    if proofs:
        proof_log, _ = proofs.communicate()
        print(proof_log, end="")
        if proofs.returncode == 0:
            proved = {line.split()[1] for line in proof_log.splitlines()
                      if line.startswith("PASS M")}
        else:
            print("the equivalence proofs failed, so no survivor counts as equivalent")
    for row, state, seconds, cpu in results:
        note = ""
        if state != "KILLED":
            if row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif row["id"] in proved and state == "SURVIVED":
                note = f" (equivalent: dv/mutants/equiv/{row['id']}.eqy, proved in this run)"
            else:
                bad += 1
        print(f"{row['id']} {row['unit']:10s} {row['class']:7s} {state}{note}  {row['file']}:{row['line']}  {row['test']} [{seconds:.0f} s, CPU {cpu:.0f} s]")
    killed = len(chosen) - bad
    rows_cpu = sum(result[3] for result in results)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time of the faulty copies, builds included: {rows_cpu / 60:.1f} min; "
          f"of the whole run: {(usage.ru_utime + usage.ru_stime) / 60:.1f} min")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
