#!/usr/bin/env bash
# Elaborates the default build of bmb_tcspc in Yosys (read_slang), the SRAM macros as black
# boxes, and fails on a latch, a combinational loop, an undriven or a multiply driven net.
# Usage: syn/elab.sh RTL_FILE_LIST OUT_DIR
set -euo pipefail

rtl_f=${1:?file list}
out=${2:?output folder}
yosys=${YOSYS:-yosys}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
log=$out/yosys.log

# slang's data flow analysis first: read_slang turns a never assigned variable or an
# undriven output port into a constant x without a word, so these are checked here
echo "elab: slang driver analysis (latches, undriven nets, ports and variables)"
"${SLANG:-slang}" -D SYNTHESIS --top bmb_tcspc -Wnone -Winferred-latch -Wundriven-net \
  -Wundriven-port -Wunassigned-variable -Werror --error-limit 50 \
  --suppress-warnings "$here/bmb_macros_bb.v" -F "$rtl_f" "$here/bmb_macros_bb.v" \
  > "$out/slang.log" 2>&1 || { cat "$out/slang.log"; echo "elab: FAILED in slang"; exit 1; }

# Yosys: check -assert fails on loops, undriven and multiply driven nets; the select fails
# on latches
echo "elab: Yosys read_slang, proc, flatten, check"
status=0
TMPDIR=${TMPDIR:-/tmp} "$yosys" -q -l "$log" -p "
  read_verilog -lib $here/bmb_macros_bb.v
  read_slang --top bmb_tcspc -F $rtl_f
  hierarchy -check -top bmb_tcspc
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
  tee -o $out/stat.txt stat
" > "$out/yosys.out" 2>&1 || status=$?

# Belt and braces: the messages of latches, loops and driver conflicts anywhere in the log
if grep -nE 'Latch inferred|latch inferred|found logic loop|multiple conflicting drivers|used signal without driver|is used but has no driver' "$log"; then
  echo "elab: the log above reports a latch, loop or driver problem"
  status=1
fi
if [ "$status" -ne 0 ]; then
  tail -n 40 "$out/yosys.out"
  echo "elab: FAILED (exit $status), log $log"
  exit 1
fi
grep -E 'cells|fakeram' "$out/stat.txt" | head -n 20 || true
echo "elab: bmb_tcspc elaborated clean, log $log"
