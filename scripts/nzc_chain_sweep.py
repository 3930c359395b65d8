#!/usr/bin/env python3
"""Run stimulus cases through the C model of the whole chain over seeds and start beats, with the payload and
event checks of the system runs."""

import argparse
import concurrent.futures
import contextlib
import io
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "gen"))
import nzc_events  # noqa: E402
import nzc_frames  # noqa: E402

MODEL = ["ingest", "tuner", "buf", "mf", "timing", "eq", "carrier", "frame", "engine", "dma"]
CHECKS = {
    "steps": (["--min-frames", "4"], ["--hold-lock"]),
    "fade": (["--min-frames", "2"], ["--los", "512", "--reacquire", "4096", "--unlock"]),
}


def build(out, hold_jobs):
    include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                             check=True).stdout.strip()
    binary = out / ("nzc_chain" if hold_jobs is None else f"nzc_chain_hold{hold_jobs}")
    sources = [str(ROOT / "dv" / "model" / f"nzc_model_{name}.c") for name in MODEL]
    option = [] if hold_jobs is None else [f"-DNZC_HOLD_JOBS={hold_jobs}"]
    subprocess.run(["gcc", "-O2", "-std=gnu99", f"-I{include}/include/vltstd", "-o", str(binary)] + option + [
                    str(ROOT / "dv" / "top" / "load" / "nzc_chain.c"), str(ROOT / "dv" / "tb" / "nzc_tb_cfg.c")]
                   + sources + ["-lm"], check=True)
    return binary


def generate(case, first, last, out, prefix):
    if all((out / f"{prefix}{seed}.beats.bin").exists() for seed in range(first, last + 1)):
        return
    with open(out / f"{prefix}generate.log", "w") as log:
        subprocess.run([sys.executable, str(ROOT / "dv" / "gen" / "nzc_gen.py"), str(case), "--seed", str(first),
                        "--trials", str(last - first + 1), "--binary", "--out", str(out), "--run", prefix],
                       stdout=log, check=True)


def trial(binary, out, run, beat, checks):
    rings = out / f"{run}_{beat}_{binary.name}.rings"
    events = out / f"{run}_{beat}_{binary.name}.events"
    subprocess.run([str(binary), str(out), run, str(beat), str(rings), str(events)], check=True)
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        frames = nzc_frames.main([str(rings), "--out", str(out), "--run", run] + checks[0])
        channel = nzc_events.main([str(rings), "--events", str(events), "--out", str(out), "--run", run]
                                  + checks[1])
    return run, beat, frames == 0 and channel == 0, text.getvalue()


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case.json:FIRST-LAST, the seeds to run")
    parser.add_argument("--checks", choices=sorted(CHECKS), default="steps",
                        help="steps: quarter-step runs, fade: loss-of-signal runs")
    parser.add_argument("--beats", default="1900:2020:6", help="first:last:step of the carrier's start beat")
    parser.add_argument("--out", default="build/chain")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--hold-jobs", type=int,
                        help="build the model with this bound of the frequency hold in jobs, 0 for no hold")
    args = parser.parse_args(argv)

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    binary = build(out, args.hold_jobs)
    first_beat, last_beat, step = (int(field) for field in args.beats.split(":"))
    work = []
    cases = {}
    for item in args.cases:
        case, seeds = item.rsplit(":", 1)
        first, last = (int(field) for field in seeds.split("-"))
        prefix = pathlib.Path(case).stem + "_"
        generate(pathlib.Path(case).resolve(), first, last, out, prefix)
        runs = [f"{prefix}{seed}" for seed in range(first, last + 1)]
        cases.update({run: pathlib.Path(case).stem for run in runs})
        work += [(run, beat) for run in runs for beat in range(first_beat, last_beat + 1, step)]

    # each trial checks in its own process, because the checkers print to stdout
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = list(pool.map(trial, [binary] * len(work), [out] * len(work), [run for run, _ in work],
                                [beat for _, beat in work], [CHECKS[args.checks]] * len(work)))
    by_run = {}
    case, seeds = args.cases[0].rsplit(":", 1)
    with open(out / f"sweep_{binary.name}_{pathlib.Path(case).stem}_{seeds}.txt", "w") as log:
        for run, beat, passed, text in results:
            by_run.setdefault(run, []).append(passed)
            log.write(f"== {run} beat {beat}: {'pass' if passed else 'FAIL'}\n{text}")
    by_case = {}
    for run, passed in by_run.items():
        print(f"chain: {run}: {sum(passed)} of {len(passed)} start beats pass")
        by_case.setdefault(cases[run], []).extend(passed)
    for case, passed in by_case.items():
        print(f"chain: {binary.name}: {case}: {sum(passed)} of {len(passed)} trials pass")
    total = sum(passed for _, _, passed, _ in results)
    print(f"chain: {binary.name}: {total} of {len(results)} trials pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
