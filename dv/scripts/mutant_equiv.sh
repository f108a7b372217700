#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the original with Yosys
# (equiv_make, equiv_simple, equiv_induct), RAM wrappers as black boxes.
# equiv_struct first merges the cells that gold and gate share, which cuts the
# proof to a third. Every $equiv cell it adds must still be proven.
# Options after TOP:
#   bb:FILE      only the module header of FILE is read, so the submodule stays
#                a black box. Its outputs become free inputs shared by gold and
#                gate, and its inputs must be proven equal.
#   nomatch:NAME gold's and gate's NAME are not paired, for a net that differs
#                where no output can see it (a reset value, a tied pin), so
#                that the outputs alone are proven.
#   pdk:PATH     the PDK's behavioural model $PDK_ROOT/PATH, without its
#                celldefine marks (read as a black box otherwise) and without
#                the real-valued time stamps of the two-port model, which
#                nothing reads and the front end cannot elaborate.
#   -OPTION      passed to read_slang (-DKG_SRAM_MACROS, -GDepth=512).
# A model's tied BIST pins reach its multiplexers only after flattening, so
# those designs are flattened and optimized before the memories are mapped.
# After equiv_struct, opt_merge joins the cells that gold and gate still hold
# twice with the same inputs, such as array bits that feed themselves back,
# which equiv_struct leaves, so that only the cells the mutant reaches go to
# the SAT solver.
# Usage: mutant_equiv.sh ID TOP [OTHER_RTL_FILES | bb:FILE | pdk:PATH | nomatch:NAME | -OPTION ...]
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
top=$2
shift 2
dir=build/equiv/$id
rm -rf "$dir"
mkdir -p "$dir"
options=""
blackboxes=""
cut=""
keep=""
steps="prep -top $top; memory_map; opt_clean; flatten;"
make_options=""
files=""
for argument in "$@"; do
  case $argument in
    -*) options="$options $argument" ;;
    pdk:*)
      source=$PDK_ROOT/${argument#pdk:}
      [ -f "$source" ] || { echo "mutant $id: no PDK model $source" >&2; exit 1; }
      model=$dir/pdk_$(basename "$source")
      grep -v -e '^`\(end\)\?celldefine' -e '^\s*real\s' -e '=\s*\$realtime;' "$source" >"$model"
      files="$files $model"
      steps="prep -top $top; flatten; opt; memory_map; opt_clean;"
      ;;
    nomatch:*)
      echo "${argument#nomatch:}" >>"$dir/blacklist"
      make_options="-blacklist $dir/blacklist"
      ;;
    bb:*)
      source=${argument#bb:}
      stub=$dir/bb_$(basename "$source")
      # Header up to the end of the port list, then an empty body
      awk '/^module/ {on = 1} on {print} on && /^\);/ {exit}' "$source" >"$stub"
      grep -q '^);' "$stub" || { echo "mutant $id: no port list in $source" >&2; exit 1; }
      echo endmodule >>"$stub"
      files="$files $stub"
      blackboxes=" --empty-blackboxes"
      keep="design -copy-from gold =A:blackbox;"
      cut="cutpoint -blackbox;"
      ;;
    *) files="$files $argument" ;;
  esac
done
options="$options$blackboxes"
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
    parameter bit OutReg = 1'b0,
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
# The RAM wrapper's own rows read the wrapper itself, not its black box
common="rtl/pkg/kg_pkg.sv $dir/ram_bb.sv $files"
case $(basename "$(cut -d, -f3 <<<"$row")") in
  kg_ram_sp.sv) common="rtl/pkg/kg_pkg.sv $files" ;;
esac
TMPDIR=/tmp yosys -q -l "$dir/equiv.log" -p "
  read_slang --ignore-assertions$options --top $top $common $dir/gold.sv; $steps
  rename $top gold; design -stash gold;
  read_slang --ignore-assertions$options --top $top $common $dir/gate.sv; $steps
  rename $top gate; design -stash gate;
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; $keep
  equiv_make $make_options gold gate equiv; hierarchy -top equiv; $cut async2sync;
  equiv_struct; opt_merge -share_all; equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert"
echo "mutant $id: proven equivalent"
