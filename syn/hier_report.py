#!/usr/bin/env python3
"""Breakdown of a hierarchical synthesis by submodule, from its Yosys stat report."""
import re
import sys
from collections import OrderedDict

FLOP = re.compile(r"sg13g2_(dfrbp|dfrbpq|sdfbbp|dllr|dlhq|dlhr|dllrq|dlhrq)_")


def read_modules(path):
    """Local cells, flops and area of every module block of the report."""
    modules = OrderedDict()
    name = None
    with open(path) as report:
        for line in report:
            head = re.match(r"=== (.+) ===", line)
            if head:
                name = head.group(1)
                if name == "design hierarchy":
                    name = None
                else:
                    modules[name] = {"cells": None, "flops": 0, "area": None}
                continue
            if name is None:
                continue
            fields = line.split()
            if len(fields) == 3 and fields[2] == "cells":
                modules[name]["cells"] = int(fields[0])
            elif len(fields) == 3 and FLOP.match(fields[2]):
                modules[name]["flops"] += int(fields[0])
            area = re.match(r"\s*Chip area for module '\\?(\S+)': ([0-9.]+)", line)
            if area:
                modules[name]["area"] = float(area.group(2))
    for name, stat in modules.items():
        if stat["cells"] is None or stat["area"] is None:
            sys.exit("%s: no cell count or area for module %s" % (path, name))
    if not modules:
        sys.exit("%s: no module in the report" % path)
    return modules


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: hier_report.py SYNTH_STAT TOP")
    modules = read_modules(sys.argv[1])
    top = sys.argv[2]
    if top not in modules:
        sys.exit("%s: top module %s not in the report" % (sys.argv[1], top))

    # Instance path of each module below the top, from its uniquified name
    paths = {}
    for name in modules:
        if name == top:
            continue
        kind, _, path = name.partition("$" + top + ".")
        if not path:
            sys.exit("module %s is not uniquified below %s" % (name, top))
        paths[name] = (kind, path)

    def parent(path):
        owners = [p for _, p in paths.values() if path.startswith(p + ".")]
        return max(owners, key=len) if owners else None

    # Children of the top, each with its whole subtree, grouped by module
    groups = OrderedDict()
    for name, (kind, path) in paths.items():
        if parent(path) is not None:
            continue
        group = groups.setdefault(kind, {"count": 0, "cells": 0, "flops": 0, "area": 0.0})
        group["count"] += 1
        for other, (_, other_path) in paths.items():
            if other_path == path or other_path.startswith(path + "."):
                for key in ("cells", "flops", "area"):
                    group[key] += modules[other][key]

    total = {key: sum(m[key] for m in modules.values()) for key in ("cells", "flops", "area")}
    rows = [("%s (own logic)" % top, 1, modules[top])]
    rows += [("%s" % kind, group["count"], group) for kind, group in groups.items()]
    print("| Submodule | Instances | Cells | Flops | Area (mm2) | Share of area |")
    print("|---|---:|---:|---:|---:|---:|")
    for label, count, stat in rows:
        print("| %s | %d | %s | %s | %.3f | %.0f%% |" % (label, count, format(stat["cells"], ","),
                                                      format(stat["flops"], ","), stat["area"] / 1e6,
                                                      100.0 * stat["area"] / total["area"]))
    print("| total | | %s | %s | %.3f | 100%% |" % (format(total["cells"], ","), format(total["flops"], ","),
                                                    total["area"] / 1e6))


if __name__ == "__main__":
    main()
