#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the original with Yosys
# (equiv_make, equiv_simple, equiv_induct), RAM wrappers as black boxes.
# equiv_struct first merges the cells that gold and gate share, which cuts the
# proof to a third. Every $equiv cell it adds must still be proven.
# Usage: mutant_equiv.sh ID TOP [OTHER_RTL_FILES...]
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
top=$2
shift 2
dir=build/equiv/$id
mkdir -p "$dir"
row=$(grep "^$id," dv/mutants/table.csv)
python3 - "$row" "$dir" <<'PY'
import csv, sys
row = next(csv.reader([sys.argv[1]]))
path, line, old, new = row[2], int(row[3]), row[5], row[6]
text = open(path).read().split("\n")
assert old in text[line - 1], "mutant line not found"
open(f"{sys.argv[2]}/gold.sv", "w").write("\n".join(text))
text[line - 1] = text[line - 1].replace(old, new, 1)
open(f"{sys.argv[2]}/gate.sv", "w").write("\n".join(text))
PY
cat >"$dir/ram_bb.sv" <<'SV'
(* blackbox *)
module kg_ram_sp #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);
endmodule
SV
common="rtl/pkg/kg_pkg.sv $dir/ram_bb.sv $*"
TMPDIR=/tmp yosys -q -l "$dir/equiv.log" -p "
  read_slang --ignore-assertions --top $top $common $dir/gold.sv; prep -top $top; memory_map; opt_clean; flatten;
  rename $top gold; design -stash gold;
  read_slang --ignore-assertions --top $top $common $dir/gate.sv; prep -top $top; memory_map; opt_clean; flatten;
  rename $top gate; design -stash gate;
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate;
  equiv_make gold gate equiv; hierarchy -top equiv; async2sync;
  equiv_struct; equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert"
echo "mutant $id: proven equivalent"
