#!/usr/bin/env python3
"""Run SymbiYosys proofs task by task and accept only a proof or a bounded pass at the stated depth."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

import nzc_sim

ROOT = pathlib.Path(__file__).resolve().parent.parent


def sections(text):
    parts = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^\[([^\]]+)\]\s*$", line)
        if match:
            name = match.group(1).strip()
            parts.setdefault(name, [])
        elif name is not None:
            parts[name].append(line)
    return parts


def task_value(lines, task, key):
    # "key value" or "task: key value"; a task line overrides a common one
    value = None
    for line in lines:
        line = line.split("#")[0].strip()
        match = re.match(r"^(?:([\w ]+):\s*)?(\S+)\s*(.*)$", line)
        if not match or match.group(2) != key:
            continue
        tags = match.group(1)
        if tags is None or (task and task in tags.split()):
            value = match.group(3).strip()
    return value


def plan(sby_file):
    parts = sections(sby_file.read_text())
    tasks = [line.split("#")[0].split()[0] for line in parts.get("tasks", []) if line.split("#")[0].strip()]
    entries = []
    for task in tasks or [None]:
        mode = task_value(parts.get("options", []), task, "mode")
        depth = task_value(parts.get("options", []), task, "depth")
        engine_line = next((line.split(":", 1)[-1].strip() for line in parts.get("engines", [])
                            if line.strip() and not line.strip().startswith("#")
                            and (":" not in line or task and line.split(":")[0].strip() == task)), "")
        entries.append((task, mode, depth, engine_line))
    return entries


def claim(mode, depth, engine):
    if mode == "prove" and "pdr" in engine:
        return "proved, unbounded (abc pdr)", True
    if mode == "prove" and depth:
        return f"proved by k-induction, depth {depth}", True
    if mode == "bmc" and depth:
        return f"bounded, depth {depth}", True
    if mode == "cover" and depth:
        return f"every cover reached within depth {depth}", True
    return f"mode {mode} states no depth", False


def run_task(sby_file, task, mode, depth, engine, out_root, timeout):
    name = sby_file.stem + (f"_{task}" if task else "")
    work = out_root / name
    shutil.rmtree(work, ignore_errors=True)
    out_root.mkdir(parents=True, exist_ok=True)
    log = out_root / f"{name}.log"
    text, stated = claim(mode, depth, engine)
    if not stated:
        return name, False, text, 0.0
    command = ["sby", "-f", "-d", str(work), sby_file.name] + ([task] if task else [])
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            status = subprocess.run(command, cwd=sby_file.parent, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=dict(os.environ, TMPDIR="/tmp")).returncode
    except subprocess.TimeoutExpired:
        return name, False, f"time-out after {timeout} s ({log.relative_to(ROOT)})", time.monotonic() - start
    wall = time.monotonic() - start
    output = log.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if status != 0 or len(done) != 1 or done[0][0] != "PASS":
        result = done[0][0] if done else f"exit {status}"
        return name, False, f"{result}, wanted {text} ({log.relative_to(ROOT)})", wall
    return name, True, f"{text}, {wall:.0f} s", wall


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sby", nargs="*")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--results", default="build/results/formal.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--prefix", default="formal")
    args = parser.parse_args()

    rows = []
    if shutil.which("sby") is None:
        rows.append((f"{args.prefix}:tools", False, "sby not found", 0.0))
    elif not args.sby:
        rows.append((f"{args.prefix}:files", False, "no sby files", 0.0))
    else:
        jobs = []
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for item in args.sby:
                sby_file = (ROOT / item).resolve()
                if not sby_file.exists():
                    rows.append((f"{args.prefix}:{item}", False, "file not found", 0.0))
                    continue
                for task, mode, depth, engine in plan(sby_file):
                    jobs.append(pool.submit(run_task, sby_file, task, mode, depth, engine, ROOT / args.out,
                                            args.timeout))
            for job in jobs:
                name, ok, text, wall = job.result()
                rows.append((f"{args.prefix}:{name}", ok, text, wall))

    known = nzc_sim.known_issues()
    out = []
    for key, ok, text, _ in rows:
        verdict = "PASS" if ok else ("KNOWN" if key in known else "FAIL")
        if verdict == "KNOWN":
            text = f"{known[key]}: {text}"
        out.append(f"{verdict:5} {key} {text}".rstrip())
    results = ROOT / args.results
    results.parent.mkdir(parents=True, exist_ok=True)
    results.write_text("\n".join(out) + "\n")
    print("\n".join(out))
    failed = sum(line.startswith("FAIL") for line in out)
    listed = sum(line.startswith("KNOWN") for line in out)
    print(f"{len(out) - failed - listed} passed, {failed} failed, {listed} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
