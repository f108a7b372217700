#!/usr/bin/env python3
"""Per-unit synthesis table from the flow's reports (make synth).

With no unit named, every unit instance of kg_top must have its reports and
the table ends with the block total. A unit given as UNIT:PART was synthesized
with PART black-boxed, and PART on its own; the unit's row adds every instance
of PART.
"""

import re
import sys
from pathlib import Path

REPORT_DIR = "reports/ihp-sg13g2/kirkcaldy"
RESULT_DIR = "results/ihp-sg13g2/kirkcaldy"

STAT_SKIP = re.compile(
    r"^(\d+\.\s.*|=== \S+ ===|\s*\+-+.*|\s*\|.*|\s*(\d+|-)\s+-\s+(wires|wire bits|public wires|"
    r"public wire bits|ports|port bits|memories|memory bits|processes))\s*$"
)
STAT_TOTAL = re.compile(r"^\s*(\d+)\s+([0-9.E+]+)\s+cells\s*$")
STAT_CELL = re.compile(r"^\s*(\d+)\s+([0-9.E+-]+|-)\s+(\S+)\s*$")
STAT_UNKNOWN = re.compile(r"^\s*Area for cell type \\?(\S+) is unknown!\s*$")
STAT_HIERARCHY = "=== design hierarchy ==="
STAT_TREE_HEADER = re.compile(r"^\s*\+-+Count including submodules\.\s*$")
STAT_AREA = re.compile(r"^\s*Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)\s*$")
STAT_SEQ = re.compile(r"^\s*of which used for sequential elements: ([0-9.]+) \(([0-9.]+)%\)\s*$")

STA_HEADER = re.compile(r"^(design|period|budgets|wns|tns|failing_endpoints|flops|latches) (\S+)$")
PATH_STAGE = re.compile(
    r"^\s*(\d+)?\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+[v^]\s+(\S+)\s+\((\S+)\)\s*$"
)
BUFFER_CELL = re.compile(r"^sg13g2_(buf|inv|dlygate)")
SEQ_CELL = re.compile(r"^sg13g2_(s?df|dl[hl])")
MACRO_CELL = re.compile(r"^RM_IHPSG13_")

# Every unit instance of kg_top: flow variant, module, black-boxed part
BLOCK = [
    ("kg_rst_sync", "kg_rst_sync", None),
    ("kg_fe", "kg_fe", None),
    ("kg_fe_e5a", "kg_fe", None),
    ("kg_code_mem", "kg_code_mem", None),
    ("kg_corr", "kg_corr", "kg_corr_engine"),
    ("kg_coh", "kg_coh", None),
    ("kg_disc", "kg_disc", None),
    ("kg_lock", "kg_lock", None),
    ("kg_loop", "kg_loop", None),
    ("kg_handover", "kg_handover", None),
    ("kg_acq", "kg_acq", "kg_acq_lane"),
    ("kg_meas", "kg_meas", None),
    ("kg_host", "kg_host", None),
]
MODULE_OF = {variant: module for variant, module, _ in BLOCK}
# kg_acq flat at 32 lanes and kg_corr flat at two engines, named on the
# command line only
MODULE_OF["kg_acq_small"] = "kg_acq"
MODULE_OF["kg_corr_small"] = "kg_corr"
# Port budgets each run must have been timed with: kg_top's, except for the
# parts, whose ports connect inside their unit
BUDGETS_OF = {"kg_acq_lane": "kg_acq", "kg_corr_engine": "part"}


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
    # A run that kept its hierarchy ends with the totals over all submodules,
    # after a tree of the submodules, whose instances are not cells
    submodules = set()
    if STAT_HIERARCHY in lines:
        start = lines.index(STAT_HIERARCHY)
        headers = [i for i in range(start, len(lines)) if STAT_TREE_HEADER.match(lines[i])]
        if len(headers) != 2:
            raise ReportError(f"{path}: unparsed design hierarchy")
        submodules = {line.split()[-1] for line in lines[headers[0] + 3:headers[1]] if line.strip()}
        start = headers[1] + 3
    result = {"cells": {}, "total": None, "area": None, "seq_area": None, "unknown": set()}
    for line in lines[start:]:
        if not line.strip() or STAT_SKIP.match(line):
            continue
        match = STAT_CELL.match(line)
        if match and (match.group(3) in submodules or match.group(3) == "submodules"):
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
        match = STAT_UNKNOWN.match(line)
        if match:
            result["unknown"].add(match.group(1))
            continue
        match = STAT_CELL.match(line)
        if match:
            # A black box has no area of its own
            area = 0.0 if match.group(2) == "-" else float(match.group(2))
            result["cells"][match.group(3)] = (int(match.group(1)), area)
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
    for key in ("design", "period", "budgets", "wns", "tns", "failing_endpoints", "flops", "latches"):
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
        "budgets": header["budgets"],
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
    module = MODULE_OF.get(unit, unit)
    if sta["design"] != module:
        raise ReportError(f"{unit}: timing report is for {sta['design']}")
    expected = BUDGETS_OF.get(unit, "kg_top")
    if sta["budgets"] != expected:
        raise ReportError(f"{unit}: timed with {sta['budgets']} port budgets, not {expected}")
    check_abc_period(work / RESULT_DIR / unit / "clock_period.txt", sta["period"])
    part_cell = re.compile(rf"(^|[\\$]){re.escape(part)}($|[\\$=])") if part else None
    macros = {n: c for n, c in stat["cells"].items() if MACRO_CELL.match(n)}
    parts = sum(c[0] for n, c in stat["cells"].items() if part_cell and part_cell.match(n))
    if part and not parts:
        raise ReportError(f"{unit}: no black-boxed {part} in its statistics")
    unknown = {n for n in stat["unknown"] if not (part_cell and part_cell.match(n))}
    if unknown:
        raise ReportError(f"{unit}: no area for {', '.join(sorted(unknown))}")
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
    if len(argv) < 2:
        print("usage: report.py WORK_HOME [UNIT[:PART]...]", file=sys.stderr)
        return 2
    work = Path(argv[1])
    whole = len(argv) == 2
    if whole:
        args = [f"{variant}:{part}" if part else variant for variant, _, part in BLOCK]
    else:
        args = argv[2:]
    rows = []
    paths = []
    errors = []
    for arg in args:
        unit, _, part = arg.partition(":")
        try:
            figures = unit_figures(work, unit, part or None)
            part_figures = unit_figures(work, part) if part else None
        except ReportError as error:
            errors.append(str(error))
            continue
        paths.append((unit, figures["sta"]))
        if part:
            paths.append((part, part_figures["sta"]))
            combined = add_parts(figures, part_figures, figures["parts"])
            rows.append((f"{unit} ({figures['parts']} x {part} black-boxed)", combined))
        else:
            figures.update(wns=figures["sta"]["wns"], tns=figures["sta"]["tns"],
                           failing=figures["sta"]["failing"])
            rows.append((unit, figures))
    # Every unit is checked before the run fails, so one run lists all that are missing
    if errors:
        for error in errors:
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
    if whole:
        print(f"| total of the block | {totals[0]:,} | {totals[1]:,} | {totals[2] / 1e6:.3f} "
              f"| {totals[3]} | {totals[4] / 1e6:.3f} | {worst:.2f} | | |")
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
