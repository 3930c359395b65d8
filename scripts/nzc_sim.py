#!/usr/bin/env python3
"""Build and run Verilator test directories (sim.f + runs) and tally the results."""

import argparse
import hashlib
import os
import pathlib
import queue
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique", "-O2",
]
LEVELS = ("O0", "O1", "O2")


def optimization(level, make_jobs):
    # OPT_FAST rather than -CFLAGS, so the constructor files that Verilator marks slow keep its default
    # level; at -O2 the coverage constructors of the system testbench took most of its build time
    return ["-MAKEFLAGS", f"OPT_FAST=-{level} OPT_GLOBAL=-{level}", "-j", str(make_jobs)]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVER_POINT_FLAGS = ["--coverage-user"]
RESULT = re.compile(r"^NZC_RESULT (PASS|FAIL) (\S+)(.*)$")
ERROR = re.compile(r"^NZC_ERROR \S+ (.*)$")
SUBCHECK = re.compile(r"^(\w+): (?:carrier \d+: )?FAIL (\w+): ")
KNOWN_ISSUES = "dv/known_issues.txt"


def core_count():
    # the cores this process may use, which taskset can make fewer than the machine has
    return len(os.sched_getaffinity(0)) or 2


def known_failures(path=None):
    # run, then the checks it is expected to fail (comma-separated), then the reason
    table = {}
    path = ROOT / (path or KNOWN_ISSUES)
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                fields = line.split(None, 2)
                checks = frozenset(fields[1].split(",")) if len(fields) > 1 else frozenset()
                table[fields[0]] = (checks, fields[2].strip() if len(fields) > 2 else "")
    return table


def known_issues():
    return {key: reason for key, (_, reason) in known_failures().items()}


def check_name(reason):
    # the check is named by the text before the first colon of its message
    name, colon, _ = reason.strip().partition(":")
    return name.strip() if colon else reason.strip()


def failed_checks(text, result_reason):
    # the checks a run reports as failed, from its NZC_ERROR lines, or else from its verdict line. a
    # checking script that names the parts it failed (events.lock, frames.count) is named by those parts
    lines = text.splitlines()
    names = {check_name(m.group(1)) for m in map(ERROR.match, lines) if m}
    if not names and result_reason.strip():
        names = {check_name(re.sub(r"\s*\(\d+ errors\)$", "", result_reason))}
    parts = {(m.group(1), f"{m.group(1)}.{m.group(2)}") for m in map(SUBCHECK.match, lines) if m}
    named = {script for script, _ in parts}
    return frozenset({name for name in names if name not in named} | {part for script, part in parts if script in names})


def read_runs(test_dir, names):
    runs = []
    for name in names:
        path = test_dir / name
        if not path.exists():
            continue
        for line in path.read_text().splitlines():
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                runs.append((fields[0], fields[1:]))
    return runs


def expand(list_file, seen=None):
    # the source list with every -f resolved, so equal testbenches share one build
    seen = seen if seen is not None else set()
    if list_file in seen:
        return []
    seen.add(list_file)
    tokens = []
    lines = (ROOT / list_file).read_text().splitlines()
    words = [word for line in lines for word in line.split("//")[0].split()]
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f" and index + 1 < len(words):
            tokens.extend(expand(words[index + 1], seen))
            index += 2
            continue
        tokens.append(word)
        index += 1
    return tokens


def folder_level(test_dir):
    # the first word of the folder's optimization file; without one, O1 for the top-level testbenches,
    # whose builds at -O2 took 60% more processor time than at -O1, and O2 for the rest
    path = test_dir / "optimization"
    words = path.read_text().split() if path.exists() else []
    level = words[0] if words else ("O1" if test_dir.parent.name == "top" else "O2")
    if level not in LEVELS:
        raise ValueError(f"{path.relative_to(ROOT)}: {level} is not one of {', '.join(LEVELS)}")
    return level


def run_timed(command, cwd, log, timeout=None, env=None):
    # wait4 gives the cpu time of the process tree, which stays meaningful on a loaded machine
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                   start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if timeout is not None and time.monotonic() - start > timeout:
                os.killpg(process.pid, 9)
                pid, status, usage = os.wait4(process.pid, 0)
                process.returncode = -9
                return None, time.monotonic() - start, usage.ru_utime + usage.ru_stime
            time.sleep(0.1)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, time.monotonic() - start, usage.ru_utime + usage.ru_stime


class Build:
    def __init__(self, obj_dir, command, coverage):
        self.obj_dir = obj_dir
        self.command = command
        self.log = obj_dir / "build.log"
        self.coverage = coverage
        self.status = None
        self.folders = []


class Suite:
    def __init__(self, args):
        self.args = args
        self.build_root = ROOT / args.build
        self.queue = queue.PriorityQueue()
        self.lock = threading.Lock()
        self.pending = 0
        self.done = threading.Event()
        self.verdicts = {}
        self.timing = []
        self.order = 0
        self.previous = self.read_previous()
        self.known = known_failures(args.known_issues)
        self.stopped = threading.Event()

    def read_previous(self):
        # longest runs first, from the last timing table if there is one
        times = {}
        path = ROOT / self.args.timing if self.args.timing else None
        if path and path.exists():
            for line in path.read_text().splitlines()[1:]:
                fields = line.split("\t")
                if len(fields) >= 3 and fields[0] == "run":
                    try:
                        times[fields[1]] = float(fields[2])
                    except ValueError:
                        pass
        return times

    def record(self, row):
        # rewritten after every task, so a stopped run still leaves its times
        with self.lock:
            self.timing.append(row)
            if self.args.timing:
                write_timing(ROOT / self.args.timing, self.timing)

    def submit(self, priority, task):
        with self.lock:
            self.pending += 1
            self.order += 1
            self.queue.put((priority, self.order, task))

    def finish(self):
        with self.lock:
            self.pending -= 1
            if self.pending == 0:
                self.done.set()

    def worker(self):
        while not self.done.is_set():
            try:
                _, _, task = self.queue.get(timeout=0.2)
            except queue.Empty:
                continue
            try:
                task()
            except Exception as error:
                print(f"nzc_sim: {error!r}", file=sys.stderr)
            finally:
                self.finish()

    def plan(self, selections):
        builds = {}
        plan = []
        for test_dir, only in selections:
            runs = read_runs(test_dir, self.args.runs_file)
            if only:
                runs = [run for run in runs if run[0] == only]
            if not runs:
                continue

            # a folder holding a file named nocoverage builds without coverage even under --coverage
            coverage = self.args.coverage and not (test_dir / "nocoverage").exists()
            points_only = any(test_dir.is_relative_to(ROOT / folder) for folder in self.args.cover_points_only)
            kinds = COVER_POINT_FLAGS if points_only else COVERAGE_FLAGS
            extra = list(self.args.verilator_arg) + (kinds if coverage else [])
            level = self.args.opt or folder_level(test_dir)
            sources = expand("rtl/nzc_macros.f") + expand(str((test_dir / "sim.f").relative_to(ROOT)))
            key = hashlib.sha1("\0".join(sources + extra + [level]).encode()).hexdigest()
            name = f"{test_dir.parent.name}_{test_dir.name}"
            if key not in builds:
                obj_dir = self.build_root / name
                command = ["verilator", *VERILATOR_FLAGS, *optimization(level, self.make_jobs()),
                           *extra, "--Mdir", str(obj_dir), "-o", "sim",
                           "-f", "rtl/nzc_macros.f", "-f", str(test_dir / "sim.f")]
                builds[key] = Build(obj_dir, command, coverage)
            build = builds[key]
            build.folders.append(test_dir)
            plan.append((test_dir, self.build_root / name, build, runs))
        return builds, plan

    def make_jobs(self):
        # the compiler jobs of one build share the cores with the other workers
        if self.args.make_jobs > 0:
            return self.args.make_jobs
        cores = core_count()
        return max(1, min(4, cores // max(1, self.args.jobs)))

    def run_build(self, build, followers):
        build.obj_dir.mkdir(parents=True, exist_ok=True)
        status, wall, cpu = run_timed(build.command, ROOT, build.log)
        build.status = status
        names = " ".join(str(d.relative_to(ROOT)) for d in build.folders)
        self.record(("build", names, wall, cpu))
        for priority, task in followers:
            self.submit(priority, task)

    def run_one(self, test_dir, run_dir, build, run_name, plusargs):
        key = f"{test_dir.relative_to(ROOT)}:{run_name}"
        if build.status != 0:
            self.verdicts[key] = (False, f"build failed, see {build.log.relative_to(ROOT)}", None)
            return
        if self.stopped.is_set():
            self.verdicts[key] = (False, "not run, an earlier run failed", None)
            return
        run_dir.mkdir(parents=True, exist_ok=True)
        log = run_dir / f"{run_name}.log"
        seed = [] if any(arg.startswith("+verilator+seed+") for arg in plusargs) else ["+verilator+seed+1"]
        coverage = [f"+verilator+coverage+file+{run_name}.cov.dat"] if build.coverage else []
        (run_dir / f"{run_name}.cov.dat").unlink(missing_ok=True)
        command = [str(build.obj_dir / "sim"), "+verilator+rand+reset+2", *seed, *coverage, *plusargs]
        env = dict(os.environ, NZC_BUILD=str(run_dir), NZC_ROOT=str(ROOT))
        status, wall, cpu = run_timed(command, run_dir, log, self.args.timeout, env)
        self.record(("run", key, wall, cpu))
        log_name = log.relative_to(ROOT)
        if status is None:
            self.verdicts[key] = (False, f"wall-clock time-out after {self.args.timeout} s ({log_name})", None)
            return
        text = log.read_text(errors="replace")
        verdicts = [m for m in map(RESULT.match, text.splitlines()) if m]
        if len(verdicts) != 1 or verdicts[0].group(2) != run_name:
            self.verdicts[key] = (False, f"{len(verdicts)} result lines (exit {status}) ({log_name})", None)
        elif verdicts[0].group(1) != "PASS" or status != 0:
            reason = verdicts[0].group(3).strip() or f"exit {status}"
            # only a run that ended on its own verdict line names the checks it failed
            checks = failed_checks(text, reason) if verdicts[0].group(1) == "FAIL" and status == 0 else None
            self.verdicts[key] = (False, f"{reason} ({log_name})", checks)
        else:
            self.verdicts[key] = (True, "", None)
        if self.args.stop_on_fail and not self.verdicts[key][0] and not self.expected(key):
            self.stopped.set()

    def expected(self, key):
        # a listed run that fails exactly the checks listed for it
        _, _, checks = self.verdicts.get(key, (False, "", None))
        return key in self.known and checks is not None and checks == self.known[key][0]

    def execute(self, selections):
        builds, plan = self.plan(selections)
        followers = {id(build): [] for build in builds.values()}
        for test_dir, run_dir, build, runs in plan:
            for run_name, plusargs in runs:
                key = f"{test_dir.relative_to(ROOT)}:{run_name}"
                unknown = 2e6 if test_dir.parent.name == "top" else 1e6
                priority = -self.previous.get(key, unknown)
                task = (lambda t=test_dir, d=run_dir, b=build, n=run_name, p=plusargs:
                        self.run_one(t, d, b, n, p))
                followers[id(build)].append((priority, task))
        if not builds:
            return plan
        ordered = sorted(builds.values(), key=lambda b: b.folders[0].parent.name != "top")
        for build in ordered:
            self.submit(-1e9, lambda b=build: self.run_build(b, followers[id(b)]))
        threads = [threading.Thread(target=self.worker, daemon=True) for _ in range(max(1, self.args.jobs))]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        return plan


def write_timing(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as out:
        out.write("kind\tname\twall_s\tcpu_s\n")
        for kind, name, wall, cpu in sorted(rows, key=lambda row: (row[0], row[1])):
            out.write(f"{kind}\t{name}\t{wall:.1f}\t{cpu:.1f}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dirs", nargs="+", help="test folder, or folder:run for one run")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--jobs", type=int, default=core_count())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--results", default="build/results/test.txt")
    parser.add_argument("--timing", default="", help="timing table written after the run")
    parser.add_argument("--runs-file", action="append", default=[],
                        help="run list file in each folder, runs unless given")
    parser.add_argument("--coverage", action="store_true", help="line, branch and cover-point coverage")
    parser.add_argument("--cover-points-only", action="append", default=[], metavar="FOLDER",
                        help="under --coverage, build the test folders inside FOLDER with cover points only")
    parser.add_argument("--verilator-arg", action="append", default=[])
    parser.add_argument("--opt", default="", choices=["", *LEVELS],
                        help="C++ optimization of every testbench build, else the folder's optimization "
                             "file or O2")
    parser.add_argument("--make-jobs", type=int, default=0,
                        help="compiler jobs of one build, from the core count and --jobs unless given")
    parser.add_argument("--known-issues", default=KNOWN_ISSUES,
                        help="list of failing runs, each with the checks it fails and the reason")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="skip the runs still queued once a run fails that is not a known issue")
    args = parser.parse_args()
    args.runs_file = args.runs_file or ["runs"]

    selections = []
    missing = []
    for item in args.dirs:
        folder, _, only = item.partition(":")
        path = ROOT / folder
        if any((path / name).exists() for name in args.runs_file) and (path / "sim.f").exists():
            selections.append((path.resolve(), only))
        elif (path / "sim.f").exists() and args.runs_file != ["runs"]:
            continue
        else:
            missing.append(item)

    suite = Suite(args)
    plan = suite.execute(selections)
    rows = [(f"missing:{item}", False, "no sim.f or runs file") for item in missing]
    for test_dir, _, _, runs in plan:
        for run_name, _ in runs:
            key = f"{test_dir.relative_to(ROOT)}:{run_name}"
            ok, reason, _ = suite.verdicts.get(key, (False, "not run", None))
            rows.append((key, ok, reason))
    for test_dir, only in selections:
        if only and not any(row[0] == f"{test_dir.relative_to(ROOT)}:{only}" for row in rows):
            rows.append((f"{test_dir.relative_to(ROOT)}:{only}", False, "no such run"))

    known = suite.known
    results = ROOT / args.results
    results.parent.mkdir(parents=True, exist_ok=True)
    passed = failed = listed = 0
    with open(results, "w") as out:
        for key, ok, reason in rows:
            if ok:
                verdict = "PASS"
                passed += 1
            elif suite.expected(key):
                verdict = "KNOWN"
                listed += 1
                reason = f"{known[key][1].rstrip('.')}: {reason}"
            elif key in known:
                verdict = "FAIL"
                failed += 1
                _, _, checks = suite.verdicts.get(key, (False, "", None))
                found = f"failed {','.join(sorted(checks))}" if checks is not None else "ended without its verdict"
                reason = f"listed as failing {','.join(sorted(known[key][0]))}, {found}: {reason}"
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
