#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table once, or run the table's active rows against their tests."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys

import nzc_formal
import nzc_sim

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
TIMING = pathlib.Path("build") / "results" / "test_timing.tsv"
SHORT_RUN = 3.0
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "active", "waiver"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r">=", ">"), (r"(?<![<>=!])>(?![>=])", ">="), (r"(?<![<>])<(?![<=])", "<="),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"(?<![+])\+(?![+:])", "-"), (r"(?<=\s)-(?=\s)", "+"),
    (r"<<", ">>"), (r">>>", ">>"), (r"(?<![&])&(?![&])", "|"), (r"(?<![|])\|(?![|])", "&"),
    (r"!(?!=)", ""), (r"~", ""),
]
CONTROL = re.compile(r"(\bif\b|\bcase\b|state|valid|ready|_en\b|enable|grant|owned|full|empty|count|pending|req|ack|flush|epoch|start|stop|busy|done|last|tok|first|sel|halt)")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|localparam|parameter|typedef|`|assert|assume|cover)|\brst_n\b")


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            if new_code != code:
                return new_code + ("//" + comment if comment else "")
    return None


def candidates(pattern):
    lines = []
    for path in sorted((ROOT / "rtl").glob(pattern)):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.search(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            lines.append(f"{path.relative_to(ROOT)}\t{number}\t{kind}")
    return lines


def shuf(lines, count):
    if not lines or count <= 0:
        return []
    drawn = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines), capture_output=True,
                           text=True, check=True).stdout.splitlines()
    return [line.split("\t") for line in drawn]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit, pattern, test, count in (spec.split(":") for spec in args.units):
        pool = [c for c in candidates(pattern) if tuple(c.split("\t")[:2]) not in taken]
        control = [c for c in pool if c.endswith("control")]
        data = [c for c in pool if c.endswith("data")]
        half = int(count) // 2
        for path, number, kind in shuf(control, int(count) - half) + shuf(data, half):
            old = (ROOT / path).read_text().splitlines()[int(number) - 1]
            rows.append({"id": next_id, "unit": unit, "file": path, "line": number, "kind": kind,
                         "old": old.strip(), "new": mutate(old).strip(), "test": test, "active": "no", "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def apply(row, text):
    lines = text.splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def proof_file(row):
    # an eqy proof where one is written, otherwise a SymbiYosys miter
    eqy = ROOT / "dv" / "mutants" / f"m{row['id']}.eqy"
    return eqy if eqy.exists() else ROOT / "dv" / "mutants" / f"m{row['id']}.sby"


def run_eqy(eqy_file, timeout):
    log = eqy_file.with_suffix(".log")
    command = ["eqy", "-f", "-d", str(eqy_file.parent / "eqy"), eqy_file.name]
    try:
        with open(log, "w") as handle:
            status = subprocess.run(command, cwd=eqy_file.parent, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=dict(os.environ, TMPDIR="/tmp")).returncode
    except subprocess.TimeoutExpired:
        return False, f"eqy ran past {timeout} s"
    partitions = log.read_text().count("Proved equivalence of partition")
    if status != 0 or partitions == 0:
        return False, f"eqy failed (status {status}, see {log})"
    return True, f"eqy proved all {partitions} partitions equivalent"


def prove_row(row):
    # the mutated module gets a _mutant suffix so that the miter holds it beside the original
    work = ROOT / "build" / "mutants" / f"proof_m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    mutated = apply(row, (ROOT / row["file"]).read_text())
    if mutated is None:
        return False, "line no longer matches the table"
    module = re.search(r"^module\s+(\w+)", mutated, flags=re.M)
    if module is None:
        return False, "no module in the mutated file"
    mutated = re.sub(r"^module(\s+)(\w+)", r"module\1\2_mutant", mutated, count=1, flags=re.M)
    mutant_file = work / ("mutant_" + pathlib.Path(row["file"]).name)
    mutant_file.write_text(mutated)
    template = proof_file(row).read_text()
    text = template.replace("@ROOT@", str(ROOT)).replace("@MUTANT@", str(mutant_file))
    # a "# unit: <file>" line names the module that instantiates the mutated one; its copy, with the
    # suffix on its own name and on that instance, takes the place of @MUTANT_UNIT@
    unit = re.search(r"^#\s*unit:\s*(\S+)", template, flags=re.M)
    if unit:
        parent = (ROOT / unit.group(1)).read_text()
        parent = re.sub(r"^module(\s+)(\w+)", r"module\1\2_mutant", parent, count=1, flags=re.M)
        parent, placed = re.subn(r"^(\s*)" + module.group(1) + r"\b", r"\1" + module.group(1) + "_mutant",
                                 parent, flags=re.M)
        if not placed:
            return False, f"{unit.group(1)} does not instantiate {module.group(1)}"
        unit_file = work / ("mutant_" + pathlib.Path(unit.group(1)).name)
        unit_file.write_text(parent)
        text = text.replace("@MUTANT_UNIT@", str(unit_file))
    sby_file = work / proof_file(row).name
    sby_file.write_text(text)
    if sby_file.suffix == ".eqy":
        proved, text = run_eqy(sby_file, 1800)
        return proved, ("proved equivalent by " + str(proof_file(row).relative_to(ROOT)) + ": " + text
                        if proved else "proof failed: " + text)
    results = []
    for task, mode, depth, engine in nzc_formal.plan(sby_file):
        results.append(nzc_formal.run_task(sby_file, task, mode, depth, engine, work / "sby", 1800))
    failed = [text for _, ok, text, _ in results if not ok]
    if failed or not results:
        return False, "proof failed: " + "; ".join(failed or ["no task"])
    return True, "proved equivalent by " + str(proof_file(row).relative_to(ROOT)) + ": " + \
        "; ".join(text for _, _, text, _ in results)


def run_seconds(test, timing):
    # processor time of the row's runs in the last timing table, None where a run is missing
    test_dir, _, run = test.partition(":")
    prefix = test_dir.rstrip("/") + ":"
    names = [name for name in timing if name.startswith(prefix) and (not run or name == prefix + run)]
    return sum(timing[name] for name in names) if names else None


def read_timing():
    timing = {}
    path = ROOT / TIMING
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) == 4 and fields[0] == "run":
                timing[fields[1]] = float(fields[3])
    return timing


def build_level(row, timing):
    # a folder that make test builds at its own level is timed at that level, so its level wins
    folder = ROOT / row["test"].partition(":")[0]
    if (folder / "optimization").exists():
        return nzc_sim.folder_level(folder)

    # at -O0 a unit testbench builds in a quarter of the time and runs 4 to 25 times slower, which pays
    # only for runs of a few seconds
    seconds = run_seconds(row["test"], timing)
    return "O0" if seconds is not None and seconds <= SHORT_RUN else "O2"


def run_row(row, timing):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "include"):
        shutil.copytree(ROOT / item, work / item)
    target = work / row["file"]
    mutated = apply(row, target.read_text())
    if mutated is None:
        return row, "gone", "line no longer matches the table"
    target.write_text(mutated)
    # only the run named in the table, or the whole folder where the table names a folder
    test_dir, _, run = row["test"].partition(":")
    level = build_level(row, timing)
    result = subprocess.run([sys.executable, "scripts/nzc_sim.py", "--jobs", "1", "--make-jobs", "1",
                             "--opt", level, "--stop-on-fail", "--build", "build/sim",
                             "--results", "build/result.txt", "--timeout", "900", row["test"]],
                            cwd=work, capture_output=True, text=True)
    text = (work / "build" / "result.txt").read_text() if (work / "build" / "result.txt").exists() else ""
    if "build failed" in text:
        return row, "no-build", "mutant does not build"
    wanted = [line for line in text.splitlines()
              if not line.startswith("KNOWN") and (not run or line.split()[1].endswith(":" + run))]
    failures = [line for line in wanted if line.startswith("FAIL")]
    if any("no such run" in line or "no sim.f or runs file" in line for line in failures):
        return row, "error", "the table names a test that does not exist"
    if any("wall-clock time-out" in line for line in failures):
        return row, "timeout", "a wall-clock time-out is not a kill"
    if failures:
        return row, "killed", ""
    if wanted and all(line.startswith("PASS") for line in wanted):
        return row, "survived", ""
    return row, "error", result.stdout[-200:]


def decide_row(row, timing):
    # a row with a committed equivalence proof is decided by the proof alone, because no test can kill an
    # equivalent mutant; a proof that no longer holds fails the row
    if proof_file(row).exists():
        return row, "equivalent", ""
    return run_row(row, timing)


def run(args):
    rows = [row for row in read_table() if row["active"] == "yes" and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("FAIL  mutants: no active rows in the table")
        return 1
    known = nzc_sim.known_issues()
    out = []
    timing = read_timing()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, note in pool.map(lambda row: decide_row(row, timing), rows):
            verdict = "PASS" if outcome == "killed" else "FAIL"
            if outcome == "equivalent":
                proved, note = prove_row(row)
                verdict = "PASS" if proved else "FAIL"
                note = "not simulated, " + note if proved else note
            if outcome == "survived" and row.get("waiver"):
                verdict = "PASS"
                note = f"waived: {row['waiver']}"
            if verdict == "FAIL" and outcome in ("survived", "equivalent") and f"mutant:{row['id']}" in known:
                verdict = "KNOWN"
                note = known[f"mutant:{row['id']}"]
            out.append(f"{verdict:5} mutant:{row['id']} {row['file']}:{row['line']} {outcome} {note}".rstrip())
    pathlib.Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.results).write_text("\n".join(out) + "\n")
    print("\n".join(out))
    failed = sum(line.startswith("FAIL") for line in out)
    listed = sum(line.startswith("KNOWN") for line in out)
    print(f"{len(out) - failed - listed} passed, {failed} failed, {listed} known issues")
    return 1 if failed else 0


def prove(args):
    rows = [row for row in read_table() if row["active"] == "yes" and proof_file(row).exists()]
    if not rows:
        print("FAIL  mutants-formal: no proof files in dv/mutants")
        return 1
    known = nzc_sim.known_issues()
    out = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (proved, note) in zip(rows, pool.map(prove_row, rows)):
            key = f"mutant-proof:{row['id']}"
            verdict = "PASS" if proved else ("KNOWN" if key in known else "FAIL")
            note = f"{known[key]}: {note}" if verdict == "KNOWN" else note
            out.append(f"{verdict:5} {key} {row['file']}:{row['line']} {note}".rstrip())
    pathlib.Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.results).write_text("\n".join(out) + "\n")
    print("\n".join(out))
    failed = sum(line.startswith("FAIL") for line in out)
    listed = sum(line.startswith("KNOWN") for line in out)
    print(f"{len(out) - failed - listed} passed, {failed} failed, {listed} known issues")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+", help="unit:rtl-glob:test-dir:count, e.g. tuner:tuner/*.sv:dv/unit/tuner:3")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=nzc_sim.core_count())
    run_parser.add_argument("--results", default="build/results/mutants.txt")
    run_parser.add_argument("--ids", type=lambda text: text.split(","), default=[], help="only these rows, e.g. 3,25")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--jobs", type=int, default=nzc_sim.core_count())
    prove_parser.add_argument("--results", default="build/results/mutants_formal.txt")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
