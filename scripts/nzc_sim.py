#!/usr/bin/env python3
"""Build and run Verilator test directories (sim.f + runs) and tally the results."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique",
    "-O2", "-CFLAGS", "-O2", "-j", "2",
]
RESULT = re.compile(r"^NZC_RESULT (PASS|FAIL) (\S+)(.*)$")


def known_issues():
    table = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                table[key] = reason.strip()
    return table


def read_runs(test_dir):
    runs = []
    for line in (test_dir / "runs").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            runs.append((fields[0], fields[1:]))
    return runs


def build(test_dir, build_root, extra):
    name = f"{test_dir.parent.name}_{test_dir.name}"
    obj_dir = build_root / name
    obj_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *extra, "--Mdir", str(obj_dir),
               "-o", "sim", "-f", "rtl/nzc_macros.f", "-f", str(test_dir / "sim.f")]
    log = obj_dir / "build.log"
    with open(log, "w") as out:
        status = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
    return obj_dir, status, log


def run_one(obj_dir, test_dir, run_name, plusargs, timeout):
    log = obj_dir / f"{run_name}.log"
    seed = [] if any(arg.startswith("+verilator+seed+") for arg in plusargs) else ["+verilator+seed+1"]
    command = [str(obj_dir / "sim"), "+verilator+rand+reset+2", *seed, *plusargs]
    env = dict(os.environ, NZC_BUILD=str(obj_dir), NZC_ROOT=str(ROOT))
    try:
        with open(log, "w") as out:
            status = subprocess.run(command, cwd=obj_dir, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=env).returncode
    except subprocess.TimeoutExpired:
        return False, f"wall-clock time-out after {timeout} s", log
    verdicts = [m for m in map(RESULT.match, log.read_text(errors="replace").splitlines()) if m]
    if len(verdicts) != 1 or verdicts[0].group(2) != run_name:
        return False, f"{len(verdicts)} result lines (exit {status})", log
    if verdicts[0].group(1) != "PASS" or status != 0:
        return False, (verdicts[0].group(3).strip() or f"exit {status}"), log
    return True, "", log


def run_dir(test_dir, build_root, timeout, extra):
    rows = []
    runs = read_runs(test_dir)
    if not runs:
        return rows
    obj_dir, status, log = build(test_dir, build_root, extra)
    for run_name, plusargs in runs:
        key = f"{test_dir.relative_to(ROOT)}:{run_name}"
        if status != 0:
            rows.append((key, False, f"build failed, see {log.relative_to(ROOT)}"))
            continue
        passed, reason, run_log = run_one(obj_dir, test_dir, run_name, plusargs, timeout)
        rows.append((key, passed, reason if passed else f"{reason} ({run_log.relative_to(ROOT)})"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dirs", nargs="+")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--results", default="build/results/test.txt")
    parser.add_argument("--verilator-arg", action="append", default=[])
    args = parser.parse_args()

    build_root = ROOT / args.build
    dirs = [ROOT / d for d in args.dirs if (ROOT / d / "runs").exists()]
    known = known_issues()
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_dir, d, build_root, args.timeout, args.verilator_arg) for d in dirs]
        for future in futures:
            rows.extend(future.result())

    results = ROOT / args.results
    results.parent.mkdir(parents=True, exist_ok=True)
    passed = failed = listed = 0
    with open(results, "w") as out:
        for key, ok, reason in rows:
            if ok:
                verdict = "PASS"
                passed += 1
            elif key in known:
                verdict = "KNOWN"
                listed += 1
                reason = f"{known[key]}: {reason}"
            else:
                verdict = "FAIL"
                failed += 1
            line = f"{verdict:5} {key} {reason}".rstrip()
            print(line)
            out.write(line + "\n")
    print(f"{passed} passed, {failed} failed, {listed} known issues")
    return 0 if failed == 0 and rows else 1


if __name__ == "__main__":
    sys.exit(main())
