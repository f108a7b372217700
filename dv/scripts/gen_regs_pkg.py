#!/usr/bin/env python3
"""Writes dv/tb/common/kg_regs_pkg.sv from sw/kg_regs.h, so that testbenches
and software share one register map.

gen_regs_pkg.py: writes the package.
gen_regs_pkg.py --check: fails when the committed package differs from the
header's translation.
gen_regs_pkg.py --probe DIR: writes a C program and an SV testbench that print
every constant and every macro at fixed arguments, for the regs_pkg test to
compare.

Every line of the header must be understood: an unknown line stops the script.
"""
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HEADER = os.path.join(ROOT, "sw", "kg_regs.h")
PACKAGE = os.path.join(ROOT, "dv", "tb", "common", "kg_regs_pkg.sv")

C_TYPES = {"uint8_t": 8, "int8_t": 8, "uint16_t": 16, "int16_t": 16, "uint32_t": 32, "int32_t": 32,
           "uint64_t": 64, "int64_t": 64}
# Arguments used by the probe, chosen to set high bits that a mask must drop
PROBE_ARGS = [0, 1, 5, 0x3F, 0x12345678, 0xFEDCBA9876543210]


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    return text


def translate(expr):
    """C macro body to an SV expression of 64 bits or less."""
    expr = " ".join(expr.split())
    for ctype, width in C_TYPES.items():
        expr = re.sub(r"\(\s*" + ctype + r"\s*\)\s*\(", f"{width}'(", expr)
        expr = re.sub(r"\(\s*" + ctype + r"\s*\)\s*(\w+)", f"{width}'(\\1)", expr)
    if re.search(r"\b(u?int\d+_t)\b", expr):
        raise ValueError(f"cast not translated: {expr}")
    expr = re.sub(r"\b0x([0-9A-Fa-f]+)u\b", lambda m: f"32'h{m.group(1).upper()}", expr)
    expr = re.sub(r"\b(\d+)u\b", r"32'd\1", expr)
    if re.search(r"\b0x|\b\d+[uUlL]\b", expr):
        raise ValueError(f"literal not translated: {expr}")
    return expr


def parse(text):
    """Constants, macros and record structs of the header, in order."""
    items = []
    lines = strip_comments(text).replace("\\\n", " ").split("\n")
    index = 0
    while index < len(lines):
        line = lines[index].strip()
        index += 1
        if not line or line in ("#endif",) or line.startswith("#include") or line.startswith("#ifndef KG_REGS_H") \
                or line == "#define KG_REGS_H":
            continue
        match = re.match(r"#define\s+(\w+)\(([^)]*)\)\s+(.+)$", line)
        if match:
            params = [p.strip() for p in match.group(2).split(",")]
            body = translate(match.group(3))
            # Argument names such as bit are SV keywords
            for param in params:
                body = re.sub(r"\b" + param + r"\b", "arg_" + param, body)
            items.append(("macro", match.group(1), ["arg_" + p for p in params], body))
            continue
        match = re.match(r"#define\s+(\w+)\s+(.+)$", line)
        if match:
            items.append(("const", match.group(1), [], translate(match.group(2))))
            continue
        if line == "typedef struct {":
            fields = []
            while True:
                line = lines[index].strip()
                index += 1
                end = re.match(r"\}\s*(\w+);$", line)
                if end:
                    items.append(("struct", end.group(1), fields, ""))
                    break
                field = re.match(r"(u?int\d+_t)\s+(\w+);$", line)
                if not field:
                    raise ValueError(f"struct field not understood: {line}")
                fields.append((field.group(2), C_TYPES[field.group(1)]))
            continue
        match = re.match(r"_Static_assert\(sizeof\((\w+)\) == (\d+),", line)
        if match:
            items.append(("size", match.group(1), [], match.group(2)))
            continue
        raise ValueError(f"header line not understood: {line}")
    return items


def package(items):
    out = ["// Register map of sw/kg_regs.h for the testbenches, written by dv/scripts/gen_regs_pkg.py",
           "// from the header. Do not edit: change the header and run the script.",
           "package kg_regs_pkg;", ""]
    for kind, name, params, body in items:
        if kind == "const":
            value = body if re.fullmatch(r"32'h[0-9A-F]+", body) else f"32'({body})"
            out.append(f"  localparam logic [31:0] {name} = {value};")
        elif kind == "macro":
            args = ", ".join(f"input logic [63:0] {p}" for p in params)
            out.append(f"  function automatic logic [31:0] {name}({args});")
            out.append(f"    return 32'({body});")
            out.append("  endfunction")
        elif kind == "struct":
            # C lays the first field at the lowest address, a packed struct at the lowest bits
            out.append("")
            out.append("  typedef struct packed {")
            for field, width in reversed(params):
                out.append(f"    logic [{width - 1}:0] {field};")
            out.append(f"  }} {name};")
            out.append("")
        elif kind == "size":
            out.append(f"  localparam int unsigned {name.upper()}_BYTES = {body};")
    out += ["", "endpackage", ""]
    return "\n".join(out)


def probe(items, folder):
    """A C program and an SV testbench that print the same lines."""
    c_lines = ["#include <stdio.h>", "#include <inttypes.h>", '#include "kg_regs.h"', "int main(void) {"]
    sv_lines = ["module tb_regs_probe;", "  import kg_regs_pkg::*;", "  initial begin"]
    for kind, name, params, body in items:
        if kind == "const":
            c_lines.append(f'  printf("{name} %08" PRIx32 "\\n", (uint32_t)({name}));')
            sv_lines.append(f'    $display("{name} %08h", {name});')
        elif kind == "macro":
            for value in PROBE_ARGS:
                args = [value] * len(params)
                c_args = ", ".join(f"UINT64_C({a})" for a in args)
                sv_args = ", ".join(f"64'd{a}" for a in args)
                c_lines.append(f'  printf("{name}({value}) %08" PRIx32 "\\n", (uint32_t)({name}({c_args})));')
                sv_lines.append(f'    $display("{name}({value}) %08h", {name}({sv_args}));')
        elif kind == "struct":
            bits = sum(width for _, width in params)
            c_lines.append(f'  printf("{name} bits %u\\n", (unsigned)(8 * sizeof({name})));')
            sv_lines.append(f'    $display("{name} bits %0d", $bits({name}));')
            offset = 0
            for field, width in params:
                c_lines.append(f'  printf("{name}.{field} %u\\n", (unsigned)(8 * offsetof({name}, {field})));')
                sv_lines.append(f'    $display("{name}.{field} %0d", {offset});')
                offset += width
        elif kind == "size":
            c_lines.append(f'  printf("{name} bytes %u\\n", (unsigned)sizeof({name}));')
            sv_lines.append(f'    $display("{name} bytes %0d", {name.upper()}_BYTES);')
    c_lines.insert(0, "#include <stddef.h>")
    c_lines += ["  return 0;", "}", ""]
    sv_lines += ["    $finish;", "  end", "endmodule", ""]
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "probe.c"), "w") as handle:
        handle.write("\n".join(c_lines))
    with open(os.path.join(folder, "tb_regs_probe.sv"), "w") as handle:
        handle.write("\n".join(sv_lines))


def main():
    with open(HEADER) as handle:
        items = parse(handle.read())
    text = package(items)
    if len(sys.argv) == 2 and sys.argv[1] == "--check":
        with open(PACKAGE) as handle:
            if handle.read() != text:
                print("gen_regs_pkg: kg_regs_pkg.sv differs from sw/kg_regs.h, run the script")
                return 1
        print(f"gen_regs_pkg: package matches the header ({len(items)} items)")
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "--probe":
        probe(items, sys.argv[2])
        return 0
    if len(sys.argv) != 1:
        print(__doc__)
        return 2
    os.makedirs(os.path.dirname(PACKAGE), exist_ok=True)
    with open(PACKAGE, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
