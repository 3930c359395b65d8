#!/usr/bin/env python3
"""Merge the coverage of the test runs and report RTL lines, branches and the test plan's cover points."""

import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

import nzc_sim

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case", "default"}


def results_line(out, verdict, key, text):
    line = f"{verdict:5} {key} {text}".rstrip()
    print(line)
    out.append(line)


def read_points(path):
    # SystemC::Coverage-3: C '<key><value>...' count, keys after \001, values after \002
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C '"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            key, _, value = item.partition("\002")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def line_set(spec, default):
    lines = set()
    for part in (spec or default).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, errors):
    # path prefix, or file:first[-last], then the reason
    rules = []
    if not path.exists():
        errors.append(f"{path.relative_to(ROOT)} not found")
        return rules
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        target, _, reason = line.strip().partition(" ")
        match = re.match(r"^([^:]+)(?::(\d+)(?:-(\d+))?)?$", target)
        if not match or not reason.strip():
            errors.append(f"{path.relative_to(ROOT)}:{number}: needs a path or file:lines and a reason")
            continue
        first = int(match.group(2)) if match.group(2) else None
        last = int(match.group(3) or match.group(2)) if match.group(2) else None
        rules.append((match.group(1), first, last))
    return rules


def excluded(rules, file_name, line):
    for target, first, last in rules:
        if first is None:
            if file_name == target or file_name.startswith(target.rstrip("/") + "/"):
                return True
        elif file_name == target and first <= line <= last:
            return True
    return False


def read_plan(path, errors):
    # group, point, checker file:label or '-', description
    plan = []
    if not path.exists():
        errors.append(f"{path.relative_to(ROOT)} not found")
        return plan
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if len(fields) < 4:
            errors.append(f"{path.relative_to(ROOT)}:{number}: needs group, point, label and description")
            continue
        plan.append(fields)
    return plan


def label_spans(file_name, label):
    # the lines of each labelled cover, from its label up to two lines on and before the next label;
    # a label ending in * names every cover whose label starts with the rest, one bin each
    path = ROOT / file_name
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    pattern = re.escape(label[:-1]) + r"\w*" if label.endswith("*") else re.escape(label)
    spans = {}
    for number, text in enumerate(lines, 1):
        match = re.match(rf"^\s*({pattern})\s*:", text)
        if match:
            last = number
            while last < min(number + 2, len(lines)) and not re.match(r"^\s*\w+\s*:\s*$", lines[last]):
                last += 1
            spans[match.group(1)] = (number, last)
    return spans


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/sim", help="folder searched for *.cov.dat")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--results", default="build/results/coverage.txt")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--plan", default="dv/coverage_plan.txt")
    args = parser.parse_args()

    out = []
    errors = []
    known = nzc_sim.known_issues()
    rows = []

    def verdict(key, ok, text):
        if ok:
            rows.append(("PASS", key, text))
        elif key in known:
            rows.append(("KNOWN", key, f"{known[key]}: {text}"))
        else:
            rows.append(("FAIL", key, text))

    data = sorted((ROOT / args.data).glob("**/*.cov.dat"))
    work = ROOT / args.out
    merged = work / "merged.dat"
    if shutil.which("verilator_coverage") is None:
        errors.append("verilator_coverage not found")
    elif not data:
        errors.append(f"no coverage data under {args.data}; make test writes it")
    else:
        work.mkdir(parents=True, exist_ok=True)
        merged.unlink(missing_ok=True)
        status = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                                cwd=ROOT, capture_output=True, text=True)
        if status.returncode != 0 or not merged.exists():
            errors.append(f"verilator_coverage failed: {status.stderr.strip()[-200:]}")

    rules = read_exclusions(ROOT / args.exclusions, errors)
    plan = read_plan(ROOT / args.plan, errors)
    points = []
    if not errors:
        try:
            points = read_points(merged)
        except ValueError as error:
            errors.append(str(error))
    if not errors and not points:
        errors.append("merged coverage holds no points")
    if errors:
        for error in errors:
            verdict("coverage:data", False, error)
        for kind, key, text in rows:
            results_line(out, kind, key, text)
        write(args.results, out)
        return 1

    # instances of one module are summed, so a line counts once per source file
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    user_hits = collections.defaultdict(int)
    for fields, count in points:
        file_name = fields.get("f", "")
        page = fields.get("page", "")
        line = int(fields.get("l", "0"))
        if page.startswith("v_user"):
            user_hits[(file_name, line)] += count
            continue
        if not file_name.startswith("rtl/"):
            continue
        if page.startswith("v_line"):
            for number in line_set(fields.get("S"), str(line)):
                if not excluded(rules, file_name, number):
                    line_hits[(file_name, number)] += count
        elif page.startswith("v_branch"):
            if not excluded(rules, file_name, line):
                branch_hits[(file_name, line, fields.get("n", ""), fields.get("o", ""))] += count

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, _), count in line_hits.items():
        per_file[file_name][1] += 1
        per_file[file_name][0] += count > 0
    for (file_name, *_), count in branch_hits.items():
        per_file[file_name][3] += 1
        per_file[file_name][2] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = [f"{'file':48} {'lines':>20} {'branches':>20}"]
    for file_name in sorted(per_file):
        lines_hit, lines_all, branches_hit, branches_all = per_file[file_name]
        report.append(f"{file_name:48} {lines_hit:6}/{lines_all:<6} {percent(lines_hit, lines_all):5.1f}%"
                      f" {branches_hit:6}/{branches_all:<6} {percent(branches_hit, branches_all):5.1f}%")
    lines_hit = sum(v[0] for v in per_file.values())
    lines_all = sum(v[1] for v in per_file.values())
    branches_hit = sum(v[2] for v in per_file.values())
    branches_all = sum(v[3] for v in per_file.values())
    report.append(f"{'total':48} {lines_hit:6}/{lines_all:<6} {percent(lines_hit, lines_all):5.1f}%"
                  f" {branches_hit:6}/{branches_all:<6} {percent(branches_hit, branches_all):5.1f}%")
    work.mkdir(parents=True, exist_ok=True)
    (work / "report.txt").write_text("\n".join(report) + "\n")
    missed = [f"{file_name}:{number}" for (file_name, number), count in sorted(line_hits.items()) if not count]
    missed += [f"{file_name}:{line} {kind}" for (file_name, line, _, kind), count in sorted(branch_hits.items())
               if not count]
    (work / "missed.txt").write_text("\n".join(missed) + "\n")
    print("\n".join(report))

    line_figure = percent(lines_hit, lines_all)
    branch_figure = percent(branches_hit, branches_all)
    verdict("coverage:lines", lines_all > 0 and line_figure >= TARGET,
            f"{line_figure:.1f}% ({lines_hit} of {lines_all} RTL lines), target {TARGET:.0f}%")
    verdict("coverage:branches", branches_all > 0 and branch_figure >= TARGET,
            f"{branch_figure:.1f}% ({branches_hit} of {branches_all} RTL branches), target {TARGET:.0f}%")

    # test plan cover points, counted from the database
    groups = collections.OrderedDict()
    for group, point, label, _ in plan:
        entry = groups.setdefault(group, [0, 0, []])
        entry[1] += 1
        if label == "-":
            entry[2].append(f"{point} not written")
            continue
        file_name, _, name = label.partition(":")
        spans = label_spans(file_name, name)
        if not spans:
            entry[2].append(f"{point} label {label} not found")
            continue
        bins = {}
        for cover, (first, last) in spans.items():
            counts = [count for (f, l), count in user_hits.items() if f == file_name and first <= l <= last]
            if counts:
                bins[cover] = sum(counts)
        missed = sorted(cover for cover, count in bins.items() if count == 0)
        if len(bins) < len(spans):
            entry[2].append(f"{point} not in the coverage data")
        elif len(bins) > 1 and missed:
            entry[2].append(f"{point} {len(missed)} of {len(bins)} bins never hit ({' '.join(missed)})")
        elif missed:
            entry[2].append(f"{point} never hit")
        else:
            entry[0] += 1
    for group, (hit, total, notes) in groups.items():
        text = f"{hit} of {total} hit" + (f"; {', '.join(notes)}" if notes else "")
        verdict(f"coverage:points:{group}", hit == total, text)

    for kind, key, text in rows:
        results_line(out, kind, key, text)
    write(args.results, out)
    failed = sum(line.startswith("FAIL") for line in out)
    listed = sum(line.startswith("KNOWN") for line in out)
    print(f"{len(out) - failed - listed} passed, {failed} failed, {listed} known issues")
    return 1 if failed else 0


def write(path, out):
    results = ROOT / path
    results.parent.mkdir(parents=True, exist_ok=True)
    results.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    sys.exit(main())
