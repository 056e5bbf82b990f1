#!/usr/bin/env bash
# Lists the paths from an input to an output of one unit that pass no flop, with their depth
# in generic two-input gates. Usage: syn/port_paths.sh RTL_FOLDER OUT_FOLDER UNIT [default|small]
set -euo pipefail

rtl=$(cd "${1:?RTL folder}" && pwd)
mkdir -p "${2:?output folder}"
out=$(cd "$2" && pwd)
unit=${3:?unit module}
build=${4:-default}
here=$(cd "$(dirname "$0")" && pwd)

fail() {
  echo "port-paths $unit: FAILED: $*"
  exit 1
}

for tool in yosys python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
case $build in
  default) params="" ;;
  small) params="-G Cfg=bmb_pkg::CfgSmall" ;;
  *) fail "unknown build $build (default or small)" ;;
esac
files=$(sed -e 's/#.*//' "$rtl/bmb_tcspc.f" | awk -v dir="$rtl" 'NF {print dir "/" $1}')

# Gate level without a cell library, so every bit of a path is traced on its own. The
# SRAM macros stay black boxes and end a path like a flop.
TMPDIR=/tmp yosys -q -l "$out/$unit.yosys.log" -p "
  read_verilog -lib $here/bmb_macros_bb.v
  read_slang --top $unit $params -D SYNTHESIS $(echo $files)
  hierarchy -check -top $unit
  proc
  flatten
  opt -fast
  memory -nomap
  techmap
  opt -fast
  opt_clean
  write_json $out/$unit.json
" > "$out/$unit.yosys.out" 2>&1 || { tail -n 20 "$out/$unit.yosys.out"; fail "Yosys, log $out/$unit.yosys.log"; }

python3 "$here/port_paths.py" --netlist "$out/$unit.json" --top "$unit" --out "$out/$unit.txt" \
  || fail "tracing"
echo "port-paths $unit: $(grep -c . "$out/$unit.txt" || true) paths, list $out/$unit.txt"
