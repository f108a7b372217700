#!/usr/bin/env python3
"""Per-unit synthesis table from the flow's reports (make synth).

A unit given as UNIT:PART was synthesized with PART black-boxed, and PART on
its own; the unit's row adds every instance of PART.
"""

import re
import sys
from pathlib import Path

REPORT_DIR = "reports/ihp-sg13g2/kirkcaldy"
RESULT_DIR = "results/ihp-sg13g2/kirkcaldy"

STAT_SKIP = re.compile(
    r"^(\d+\.\s.*|=== \S+ ===|\s*\+-+.*|\s*\|.*|\s*\d+\s+-\s+(wires|wire bits|public wires|"
    r"public wire bits|ports|port bits|memories|memory bits|processes))\s*$"
)
STAT_TOTAL = re.compile(r"^\s*(\d+)\s+([0-9.E+]+)\s+cells\s*$")
STAT_CELL = re.compile(r"^\s*(\d+)\s+([0-9.E+-]+)\s+(\S+)\s*$")
STAT_AREA = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([0-9.]+)\s*$")
STAT_SEQ = re.compile(r"^\s*of which used for sequential elements: ([0-9.]+) \(([0-9.]+)%\)\s*$")

STA_HEADER = re.compile(r"^(design|period|wns|tns|failing_endpoints|flops|latches) (\S+)$")
PATH_STAGE = re.compile(
    r"^\s*(\d+)?\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+[v^]\s+(\S+)\s+\((\S+)\)\s*$"
)
BUFFER_CELL = re.compile(r"^sg13g2_(buf|inv|dlygate)")
SEQ_CELL = re.compile(r"^sg13g2_(s?df|dl[hl])")
MACRO_CELL = re.compile(r"^RM_IHPSG13_")


class ReportError(Exception):
    pass


def parse_stat(path):
    """Cell counts and areas from Yosys' stat of the mapped netlist."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    start = next((i for i, line in enumerate(lines) if line.startswith("=== ")), None)
    if start is None:
        raise ReportError(f"{path}: no module statistics")
    result = {"cells": {}, "total": None, "area": None, "seq_area": None}
    for line in lines[start:]:
        if not line.strip() or STAT_SKIP.match(line):
            continue
        match = STAT_TOTAL.match(line)
        if match:
            result["total"] = int(match.group(1))
            continue
        match = STAT_AREA.match(line)
        if match:
            result["area"] = float(match.group(2))
            continue
        match = STAT_SEQ.match(line)
        if match:
            result["seq_area"] = float(match.group(1))
            continue
        match = STAT_CELL.match(line)
        if match:
            result["cells"][match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        raise ReportError(f"{path}: unparsed line: {line!r}")
    for key in ("total", "area"):
        if result[key] is None:
            raise ReportError(f"{path}: no {key} line")
    if sum(count for count, _ in result["cells"].values()) != result["total"]:
        raise ReportError(f"{path}: cell counts do not add up to {result['total']}")
    return result


def parse_sta(path):
    """Slack, flop count and the worst path from syn/sta.tcl's report."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    header = {}
    index = 0
    while index < len(lines) and STA_HEADER.match(lines[index]):
        key, value = STA_HEADER.match(lines[index]).groups()
        header[key] = value
        index += 1
    for key in ("design", "period", "wns", "tns", "failing_endpoints", "flops", "latches"):
        if key not in header:
            raise ReportError(f"{path}: no {key} line")
    rest = lines[index:]
    start = next((l.split(":", 1)[1].split(" (")[0].strip() for l in rest
                  if l.startswith("Startpoint:")), None)
    end = next((l.split(":", 1)[1].split(" (")[0].strip() for l in rest
                if l.startswith("Endpoint:")), None)
    slack = next((l.split()[0] for l in rest if l.strip().endswith("slack (MET)")
                  or l.strip().endswith("slack (VIOLATED)")), None)
    if start is None or end is None or slack is None:
        raise ReportError(f"{path}: no worst path")
    try:
        first = rest.index(next(l for l in rest if l.startswith("-----")))
        last = next(i for i, l in enumerate(rest) if l.strip().endswith("data arrival time"))
    except StopIteration as error:
        raise ReportError(f"{path}: path table not found") from error
    stages = []
    for line in rest[first + 1:last]:
        if re.search(r"clock network delay|input external delay|clock \S+ \((rise|fall) edge\)", line):
            continue
        match = PATH_STAGE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed path line: {line!r}")
        stages.append(match.group(5))
    # The launch flop's clock pin, its output and the capture pin are not logic
    cells = [cell for cell in stages[1:-1] if cell not in ("in", "out")]
    logic = [cell for cell in cells[1:] if not BUFFER_CELL.match(cell) and not SEQ_CELL.match(cell)]
    return {
        "design": header["design"],
        "period": float(header["period"]),
        "wns": float(header["wns"]),
        "tns": float(header["tns"]),
        "failing": int(header["failing_endpoints"]),
        "flops": int(header["flops"]),
        "latches": int(header["latches"]),
        "start": start,
        "end": end,
        "slack": float(slack),
        "levels": len(logic),
    }


def check_abc_period(path, period):
    """ABC maps for the period that the flow read from the SDC, which must be the clock's."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    try:
        abc_ps = float(text)
    except ValueError as error:
        raise ReportError(f"{path}: unparsed period {text!r}") from error
    if abs(abc_ps - period * 1000.0) > 0.5:
        raise ReportError(f"{path}: ABC mapped for {abc_ps} ps, the clock is {period} ns")


def unit_figures(work, unit, part=None):
    """One synthesized module: standard cells, flops, macros, timing."""
    stat = parse_stat(work / REPORT_DIR / unit / "synth_stat.txt")
    sta = parse_sta(work / REPORT_DIR / unit / "sta.rpt")
    if sta["design"] != unit:
        raise ReportError(f"{unit}: timing report is for {sta['design']}")
    check_abc_period(work / RESULT_DIR / unit / "clock_period.txt", sta["period"])
    part_cell = re.compile(rf"(^|[\\$]){re.escape(part)}($|[\\$=])") if part else None
    macros = {n: c for n, c in stat["cells"].items() if MACRO_CELL.match(n)}
    parts = sum(c[0] for n, c in stat["cells"].items() if part_cell and part_cell.match(n))
    if part and not parts:
        raise ReportError(f"{unit}: no black-boxed {part} in its statistics")
    seq = sum(c[0] for n, c in stat["cells"].items() if SEQ_CELL.match(n))
    macro_count = sum(c[0] for c in macros.values())
    macro_area = sum(c[1] for c in macros.values())
    # The timer counts the clocked macros as registers too
    if seq + macro_count != sta["flops"] + sta["latches"]:
        raise ReportError(f"{unit}: {seq} sequential cells and {macro_count} macros in stat, "
                          f"{sta['flops'] + sta['latches']} registers in timing")
    return {
        "cells": stat["total"] - macro_count - parts,
        "flops": seq,
        "std_area": stat["area"] - macro_area,
        "macros": macro_count,
        "macro_area": macro_area,
        "parts": parts,
        "sta": sta,
    }


def add_parts(unit, part, count):
    """The unit with every black-boxed instance of its part added."""
    combined = dict(unit)
    for key in ("cells", "flops", "std_area", "macros", "macro_area"):
        combined[key] = unit[key] + count * part[key]
    combined["wns"] = min(unit["sta"]["wns"], part["sta"]["wns"])
    combined["tns"] = unit["sta"]["tns"] + count * part["sta"]["tns"]
    combined["failing"] = unit["sta"]["failing"] + count * part["sta"]["failing"]
    return combined


def main(argv):
    if len(argv) < 3:
        print("usage: report.py WORK_HOME UNIT[:PART]...", file=sys.stderr)
        return 2
    work = Path(argv[1])
    rows = []
    paths = []
    try:
        for arg in argv[2:]:
            unit, _, part = arg.partition(":")
            figures = unit_figures(work, unit, part or None)
            paths.append((unit, figures["sta"]))
            if part:
                part_figures = unit_figures(work, part)
                paths.append((part, part_figures["sta"]))
                combined = add_parts(figures, part_figures, figures["parts"])
                rows.append((f"{unit} ({figures['parts']} x {part} black-boxed)", combined))
            else:
                figures.update(wns=figures["sta"]["wns"], tns=figures["sta"]["tns"],
                               failing=figures["sta"]["failing"])
                rows.append((unit, figures))
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 1

    print("| Unit | Cells | Flops | Std area (mm2) | Macros | Macro area (mm2) | WNS (ns) | TNS (ns) "
          "| Failing endpoints |")
    print("|---|---:|---:|---:|---:|---:|---:|---:|---:|")
    totals = [0, 0, 0.0, 0, 0.0]
    worst = None
    for name, row in rows:
        totals = [totals[0] + row["cells"], totals[1] + row["flops"], totals[2] + row["std_area"],
                  totals[3] + row["macros"], totals[4] + row["macro_area"]]
        worst = row["wns"] if worst is None else min(worst, row["wns"])
        print(f"| {name} | {row['cells']:,} | {row['flops']:,} | {row['std_area'] / 1e6:.3f} "
              f"| {row['macros']} | {row['macro_area'] / 1e6:.3f} | {row['wns']:.2f} "
              f"| {row['tns']:.1f} | {row['failing']:,} |")
    print(f"| total | {totals[0]:,} | {totals[1]:,} | {totals[2] / 1e6:.3f} | {totals[3]} "
          f"| {totals[4] / 1e6:.3f} | {worst:.2f} | | |")
    print()
    print("| Module | Worst path start | Worst path end | Slack (ns) | Logic levels |")
    print("|---|---|---|---:|---:|")
    for name, sta in paths:
        print(f"| {name} | `{sta['start']}` | `{sta['end']}` | {sta['slack']:.2f} | {sta['levels']} |")
    latches = [name for name, sta in paths if sta["latches"]]
    if latches:
        print(f"\nLatches in: {', '.join(latches)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
