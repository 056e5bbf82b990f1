#!/usr/bin/env bash
# Synthesizes bmb_tcspc for ASAP7 with the OpenROAD flow and times the flat netlist at the
# slow corner in OpenSTA. Usage: syn/synth.sh RTL_FOLDER OUT_FOLDER [default|small]
set -euo pipefail

rtl=$(cd "${1:?RTL folder}" && pwd)
mkdir -p "${2:?output folder}"
out=$(cd "$2" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
build=${3:-default}

fail() {
  echo "synth: FAILED: $*"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME is not the OpenROAD flow"
case $build in
  default|small) ;;
  *) fail "unknown build $build (default or small)" ;;
esac
for tool in yosys openroad sta python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$here/config.mk"
      WORK_HOME="$out/flow" BMB_RTL="$rtl" BMB_SYNTH_BUILD="$build")
results=$out/flow/results/asap7/bmb_tcspc/base
reports=$out/flow/reports/asap7/bmb_tcspc/base

# The flat netlist has no units left in it, so cells by unit come from a second run that
# keeps the hierarchy. It is only counted, never timed.
flow_hier=(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$here/config.mk"
           WORK_HOME="$out/flow_hier" BMB_RTL="$rtl" BMB_SYNTH_BUILD="$build"
           SYNTH_HIERARCHICAL=1)
reports_hier=$out/flow_hier/reports/asap7/bmb_tcspc/base

# Both syntheses from scratch every time, side by side
echo "synth: $build build, Yosys through the OpenROAD flow"
echo "synth: logs $out/flow.log and $out/flow_hier.log"
"${flow[@]}" clean_synth > "$out/flow_clean.log" 2>&1 || fail "clean_synth, log $out/flow_clean.log"
"${flow_hier[@]}" clean_synth > "$out/flow_hier_clean.log" 2>&1 \
  || fail "clean_synth, log $out/flow_hier_clean.log"
"${flow_hier[@]}" synth > "$out/flow_hier.log" 2>&1 &
hier_pid=$!
if ! "${flow[@]}" synth > "$out/flow.log" 2>&1; then
  kill "$hier_pid" 2> /dev/null || true
  tail -n 40 "$out/flow.log"
  fail "flow synthesis, log $out/flow.log"
fi
if ! wait "$hier_pid"; then
  tail -n 40 "$out/flow_hier.log"
  fail "hierarchical flow synthesis, log $out/flow_hier.log"
fi
for file in "$results/1_2_yosys.v" "$reports/synth_stat.txt" "$reports_hier/synth_stat.txt"; do
  [ -s "$file" ] || fail "flow output $file missing"
done

# Library list and macro areas as the flow sees them
libs=$("${flow[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
[ -n "$libs" ] || fail "no LIB_FILES from the flow"
macro_args=()
for lib in $libs; do
  case $(basename "$lib") in
    fakeram*.lib)
      name=$(basename "$lib" .lib)
      area=$(sed -n 's/^ *area *: *\([0-9.]*\) *;.*/\1/p' "$lib" | head -n 1)
      [ -n "$area" ] || fail "no area in $lib"
      macro_args+=(--macro-area "$name=$area")
      ;;
  esac
done

# Static timing
echo "synth: OpenSTA, log $out/sta/sta.log"
mkdir -p "$out/sta"
rm -f "$out/sta"/sta_*
BMB_LIBS="$libs" BMB_NETLIST="$results/1_2_yosys.v" BMB_SDC="$here/bmb_tcspc.sdc" \
  BMB_OUT="$out/sta" sta -no_init -no_splash -exit "$here/sta.tcl" > "$out/sta/sta.log" 2>&1 \
  || { tail -n 20 "$out/sta/sta.log"; fail "OpenSTA, log $out/sta/sta.log"; }
grep -q '^sta: done' "$out/sta/sta.log" || fail "OpenSTA stopped early, log $out/sta/sta.log"
if grep -nE '^(Error|Warning)' "$out/sta/sta.log"; then
  fail "OpenSTA reported the errors or warnings above"
fi

# Summary
python3 "$here/synth_report.py" --stat "$reports/synth_stat.txt" \
  --unit-stat "$reports_hier/synth_stat.txt" --sta "$out/sta" "${macro_args[@]}" \
  --build "$build" --project-sdc "$here/bmb_tcspc.sdc" --out "$out/synth_report.txt" \
  || fail "report"
echo "synth: report $out/synth_report.txt"
