#!/usr/bin/env python3
"""Figures of one unit's layout from the flow's reports (make pnr-UNIT)."""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")

CORNER_LINE = re.compile(r"^(\w+) (setup|hold|recovery|removal) wns (\S+) tns (\S+) endpoints (\d+)$")
AREA_LINE = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
POWER_TOTAL = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+\S+%$")
ANTENNA_NETS = re.compile(r"Found (\d+) net violations")
ANTENNA_PINS = re.compile(r"Found (\d+) pin violations")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def corner_slack(path):
    figures = {}
    for line in read(path):
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line: {line!r}")
        corner, check, wns, tns, endpoints = match.groups()
        wns, tns = float(wns), float(tns)
        if int(endpoints) == 0:
            raise ReportError(f"{path}: no {check} path at the {corner} corner")
        figures[(corner, check)] = (wns, tns)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures:
                raise ReportError(f"{path}: no {check} figures at the {corner} corner")
    return figures


def design_area(path):
    found = [AREA_LINE.match(line.strip()) for line in read(path)]
    found = [match for match in found if match]
    if not found:
        raise ReportError(f"{path}: no design area line")
    return float(found[-1].group(1)), float(found[-1].group(2))


def corner_power(path):
    """Total power of each corner from the report_power section."""
    power = {}
    corner = None
    for line in read(path):
        line = line.strip()
        if line.startswith("Corner: "):
            corner = line.split()[1]
            continue
        match = POWER_TOTAL.match(line)
        if match and corner is not None:
            power[corner] = float(match.group(4))
            corner = None
    for corner in CORNERS:
        if corner not in power:
            raise ReportError(f"{path}: no power total at the {corner} corner")
    return power


def drc_count(path):
    # The detailed router writes one "violation type" line per violation
    return sum(1 for line in read(path) if line.strip().startswith("violation type:"))


def antenna_count(path):
    """The last antenna check of detailed routing, after its repairs."""
    text = "\n".join(read(path))
    nets = ANTENNA_NETS.findall(text)
    pins = ANTENNA_PINS.findall(text)
    if not nets or not pins:
        raise ReportError(f"{path}: no antenna summary")
    return int(nets[-1]), int(pins[-1])


def main(argv):
    if len(argv) != 3:
        print("usage: pnr_report.py WORK_HOME FLOW_VARIANT", file=sys.stderr)
        return 2
    work = Path(argv[1])
    reports = work / "reports/ihp-sg13g2/kirkcaldy" / argv[2]
    logs = work / "logs/ihp-sg13g2/kirkcaldy" / argv[2]
    try:
        slack = corner_slack(reports / "6_corners.rpt")
        area, utilization = design_area(logs / "6_report.log")
        power = corner_power(reports / "6_finish.rpt")
        drc = drc_count(reports / "5_route_drc.rpt")
        antenna_nets, antenna_pins = antenna_count(logs / "5_2_route.log")
    except ReportError as error:
        print(f"pnr_report.py: {error}", file=sys.stderr)
        return 1

    print("| Corner | Setup WNS (ns) | Setup TNS (ns) | Hold WNS (ns) | Hold TNS (ns) "
          "| Recovery WNS (ns) | Removal WNS (ns) | Power (mW) |")
    print("|---|---:|---:|---:|---:|---:|---:|---:|")
    for corner in CORNERS:
        setup = slack[(corner, "setup")]
        hold = slack[(corner, "hold")]
        recovery = slack[(corner, "recovery")]
        removal = slack[(corner, "removal")]
        print(f"| {corner} | {setup[0]:.3f} | {setup[1]:.3f} | {hold[0]:.3f} | {hold[1]:.3f} "
              f"| {recovery[0]:.3f} | {removal[0]:.3f} | {power[corner] * 1e3:.2f} |")
    print()
    print(f"Design area {area / 1e6:.3f} mm2 at {utilization:.1f} % utilization, "
          f"{drc} routing DRC violations, {antenna_nets} antenna nets ({antenna_pins} pins)")
    failed = drc or antenna_nets or any(wns < 0 for wns, _ in slack.values())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
