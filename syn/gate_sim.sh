#!/usr/bin/env bash
# Top-level tests on the synthesized netlist in Verilator. Usage: syn/gate_sim.sh NETLIST OUT TEST...
set -uo pipefail

netlist=${1:?netlist}
mkdir -p "${2:?output folder}"
out=$(cd "$2" && pwd)
shift 2
tests=("$@")
[ ${#tests[@]} -gt 0 ] || { echo "gate_sim: FAILED: no test named"; exit 1; }
here=$(cd "$(dirname "$0")" && pwd)
cd "$here/.."

VERILATOR=${VERILATOR:-verilator}
PYTHON=${PYTHON:-python3}
JOBS=${JOBS:-2}
SEED=${SEED:-1}
OPT=${OPT:--O1}
BUILD_NUMBER=${BUILD_NUMBER:-0}
read -ra flags <<< "${FLAGS:-}"

fail() {
  echo "gate_sim: FAILED: $*"
  exit 1
}

# An RTL folder in place of the netlist runs the same gate build on the RTL, to compare
if [ -d "$netlist" ]; then
  [ -f "$netlist/bmb_tcspc.f" ] || fail "no file list in $netlist"
  design=(-F "$netlist/bmb_tcspc.f")
  defines=()
  echo "gate_sim: the RTL in $netlist in place of a netlist"
else
  [ -s "$netlist" ] || fail "no netlist $netlist (make synth writes it)"
  [ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
  cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  comb=("$cells"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_TT_201020.v)
  for file in "${comb[@]}" "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v"; do
    [ -f "$file" ] || fail "no cell models $file"
  done

  # Every sequential cell of the netlist needs a model of ours
  used=$(grep -oE '^\s*[A-Za-z0-9_]+_ASAP7_75t_R\b' "$netlist" | tr -d ' ' | sort -u)
  seq_cells=$(sed -n 's/^module \([A-Za-z0-9_]*\) .*/\1/p' "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v")
  ours=$(sed -n 's/^module \([A-Za-z0-9_]*\) .*/\1/p' "$here/gate_cells.v")
  for cell in $used; do
    if grep -qx "$cell" <<< "$seq_cells" && ! grep -qx "$cell" <<< "$ours"; then
      fail "sequential cell $cell has no model in syn/gate_cells.v"
    fi
  done
  echo "gate_sim: $(grep -cE '^\s*[A-Za-z0-9_]+_ASAP7_75t_R ' "$netlist") cells, $(grep -cE '^\s*fakeram7_' "$netlist") macros in $netlist"
  design=(rtl/bmb_pkg.sv "$netlist" "${comb[@]}" "$here/gate_cells.v")
  defines=(+define+BMB_GATE_NETLIST)
fi

# Only the named tests are compiled, with what they call
$PYTHON dv/tb/bmb_tb_gate_tests.py --tests "${tests[*]}" \
  --used dv/tb/bmb_tb_util.svh dv/tb/bmb_tb_regs.svh --out "$out/bmb_tb_gate_tests.svh" \
  dv/tests/top/bmb_top_tests.svh || fail "test extraction"
$PYTHON dv/tb/bmb_tb_test_processes.py --only "${tests[*]}" dv/tests/top/bmb_top_tests.svh \
  "$out/bmb_tb_test_processes.svh" || fail "test processes"

# The netlist's C++ is optimized like the RTL tests' design (OPT), the test processes not at all
echo "gate_sim: Verilator, log $out/verilator.log"
start=$(date +%s)
rm -rf "$out/obj"
$VERILATOR --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  -Werror-USERERROR -Werror-USERFATAL -j "$JOBS" -O2 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=$OPT OPT_GLOBAL=$OPT OPT_SLOW=-O0" \
  +define+BMB_GATE "${defines[@]}" +incdir+dv/tb +incdir+dv/tests/top +incdir+"$out" \
  "${design[@]}" -F dv/models/models.f \
  dv/model/bmb_ref_pkg.sv dv/tb/bmb_tb_if.sv dv/tb/bmb_tb_pkg.sv dv/tb/bmb_tb_top.sv \
  "${flags[@]}" --stats --top-module bmb_tb_top -GBuild="$BUILD_NUMBER" -Mdir "$out/obj" \
  -o Vtb > "$out/verilator.log" 2>&1
status=$?
compile=$(( $(date +%s) - start ))
if [ $status -ne 0 ] || [ ! -x "$out/obj/Vtb" ]; then
  grep -E '%Error' "$out/verilator.log" | head -20
  tail -n 20 "$out/verilator.log"
  fail "compile after $compile s, log $out/verilator.log"
fi
echo "gate_sim: compiled in $compile s"

failed=""
for test in "${tests[@]}"; do
  start=$(date +%s)
  dv/tb/run_top.sh "gate-$test" "$out/obj/Vtb" "$test" "$out/$test.log" +verilator+rand+reset+2 \
    +verilator+seed+"$SEED" +SEED="$SEED" || failed="$failed $test"
  echo "gate_sim: $test ran $(( $(date +%s) - start )) s"
done
[ -z "$failed" ] || fail "tests:$failed"
echo "gate_sim: every test passed (compile $compile s)"
