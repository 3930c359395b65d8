#!/usr/bin/env python3
"""Write the layout results of make pnr into the table of doc/implementation.rst."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
HEADING = "Layout results"
COLUMNS = [
    ("design", 20),
    ("carriers", 8),
    ("nets routed", 12),
    ("DRC", 6),
    ("setup WC", 9),
    ("setup BC", 9),
    ("hold WC", 9),
    ("hold BC", 9),
    ("area", 9),
    ("utilization", 9),
]


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def find(pattern, text, path):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        raise ReportError(f"no '{pattern}' in {path}")
    return match


def check_order(paths):
    # a layout that stopped part way leaves the reports of the one before, which must not be taken
    for path in paths:
        if not path.is_file():
            raise ReportError(f"missing {path}")
    for earlier, later in zip(paths, paths[1:]):
        if earlier.stat().st_mtime > later.stat().st_mtime:
            raise ReportError(f"{later} is older than {earlier}, so it is not from the last layout")


def layout_row(works, module, carriers):
    # an entry laid out in several build folders is taken from the one with the newest timing report
    run = pathlib.Path("asap7") / f"{module}_{carriers}c" / "base"
    found = [work for work in works if (work / "reports" / run / "pnr_timing.rpt").is_file()]
    work = max(found, key=lambda work: (work / "reports" / run / "pnr_timing.rpt").stat().st_mtime,
               default=works[0])
    reports = work / "reports" / run
    results = work / "results" / run

    timing_path = reports / "pnr_timing.rpt"
    timing = read_report(timing_path)
    nets = find(r"^summary nets (\d+) routed (\d+)$", timing, timing_path)
    slack = {}
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            found = find(rf"^summary {check} {corner} (\S+)$", timing, timing_path)
            slack[check, corner] = float(found.group(1))
    area = find(r"^Design area ([\d.]+) \S+ ([\d.]+)% utilization", timing, timing_path)

    # the router writes one violation record per line that starts with the violation type
    drc_path = reports / "5_route_drc.rpt"
    drc = read_report(drc_path)
    check_order([results / "1_2_yosys.v", drc_path, results / "6_final.odb", timing_path])
    violations = len(re.findall(r"^\s*violation type:", drc, re.MULTILINE))

    return [
        module,
        str(carriers),
        f"{int(nets.group(2)):,} of {int(nets.group(1)):,}",
        str(violations),
        f"{slack['setup', 'WC']:+.1f}",
        f"{slack['setup', 'BC']:+.1f}",
        f"{slack['hold', 'WC']:+.1f}",
        f"{slack['hold', 'BC']:+.1f}",
        f"{float(area.group(1)):,.0f}",
        f"{float(area.group(2)):.0f}%",
    ]


def list_table(rows):
    widths = " ".join(str(width) for _, width in COLUMNS)
    lines = [".. list-table::", "   :header-rows: 1", f"   :widths: {widths}", ""]
    for row in [[name for name, _ in COLUMNS]] + rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    return lines


def find_table(lines, doc_path):
    try:
        heading = lines.index(HEADING)
    except ValueError:
        raise ReportError(f"no section '{HEADING}' in {doc_path}") from None
    start = next((i for i in range(heading, len(lines)) if lines[i] == ".. list-table::"), None)
    if start is None:
        raise ReportError(f"no table in section '{HEADING}' of {doc_path}")
    end = start + 1
    while end < len(lines) and (lines[end] == "" or lines[end].startswith("   ")):
        end += 1
    while lines[end - 1] == "":
        end -= 1
    return start, end


def table_rows(lines):
    rows = []
    for line in lines:
        if line.startswith("   * - "):
            rows.append([line[len("   * - "):]])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[len("     - "):])
    return rows[1:]


def replace_table(doc_path, rows, update, drop):
    lines = doc_path.read_text().splitlines()
    start, end = find_table(lines, doc_path)
    if update:
        # rows of other designs stay in place, and a design laid out again takes its new row
        new = {row[0]: row for row in rows}
        kept = [new.pop(row[0], row) for row in table_rows(lines[start:end]) if row[0] not in drop]
        rows = kept + [row for row in rows if row[0] in new]
    lines[start:end] = list_table(rows)
    doc_path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=pathlib.Path, action="append",
                        help="build folder of the flow, repeated where entries were laid out in several")
    parser.add_argument("--doc", type=pathlib.Path, default=ROOT / "doc" / "implementation.rst")
    parser.add_argument("--update", action="store_true",
                        help="replace only the rows of the given entries and keep the others")
    parser.add_argument("--drop", action="append", default=[],
                        help="with --update, a design whose row is removed, repeated for several")
    parser.add_argument("runs", nargs="+", help="unit:module:carriers, as in NZC_PNR_RUNS")
    args = parser.parse_args()
    works = args.work or [ROOT / "build" / "syn"]

    try:
        rows = []
        for run in args.runs:
            _, module, carriers = run.split(":")
            rows.append(layout_row(works, module, int(carriers)))
        replace_table(args.doc, rows, args.update, set(args.drop))
    except ReportError as error:
        print(f"nzc_pnr_report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
