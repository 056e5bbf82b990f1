#!/usr/bin/env bash
# Lays out one unit of bmb_tcspc with the OpenROAD flow, from synthesis to detailed routing,
# and checks the result. Usage: syn/pnr.sh RTL_FOLDER OUT_FOLDER UNIT
set -euo pipefail

rtl=$(cd "${1:?RTL folder}" && pwd)
mkdir -p "${2:?output folder}"
out=$(cd "$2" && pwd)
unit=${3:?unit module}
here=$(cd "$(dirname "$0")" && pwd)

fail() {
  echo "pnr $unit: FAILED: $*"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME is not the OpenROAD flow"
for tool in yosys openroad klayout python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$here/config.mk"
      WORK_HOME="$out/flow" BMB_RTL="$rtl" BMB_UNIT="$unit" BMB_LAYOUT=1
      NUM_CORES="${NUM_CORES:-2}")
results=$out/flow/results/asap7/$unit/base
reports=$out/flow/reports/asap7/$unit/base
logs=$out/flow/logs/asap7/$unit/base

# Every run starts from scratch
start=$(date +%s)
echo "pnr $unit: OpenROAD flow, log $out/flow.log"
"${flow[@]}" clean_all > "$out/flow_clean.log" 2>&1 || fail "clean_all, log $out/flow_clean.log"
if ! "${flow[@]}" "$logs/6_report.log" > "$out/flow.log" 2>&1; then
  tail -n 40 "$out/flow.log"
  fail "flow, log $out/flow.log"
fi
"${flow[@]}" "$results/6_final.sdc" >> "$out/flow.log" 2>&1 || fail "final SDC, log $out/flow.log"
echo "$(( $(date +%s) - start ))" > "$out/wall_seconds"
echo "pnr $unit: flow done in $(( ($(date +%s) - start) / 60 )) min"
for file in 6_final.odb 6_final.sdc 6_final.spef; do
  [ -s "$results/$file" ] || fail "flow output $file missing"
done

# Library lists of the two corners as the flow sees them
corner_libs() {
  "${flow[@]}" "print-$1_LIB_FILES" | sed -n "s/^$1_LIB_FILES: //p"
}
wc_libs=$(corner_libs WC)
bc_libs=$(corner_libs BC)
[ -n "$wc_libs" ] && [ -n "$bc_libs" ] || fail "no corner libraries from the flow"

# Timing at both corners, routing, cells
echo "pnr $unit: OpenROAD checks, log $out/sta/sta.log"
mkdir -p "$out/sta"
rm -f "$out/sta"/pnr_*
BMB_WC_LIBS="$wc_libs" BMB_BC_LIBS="$bc_libs" BMB_ODB="$results/6_final.odb" \
  BMB_SDC="$results/6_final.sdc" BMB_SPEF="$results/6_final.spef" BMB_OUT="$out/sta" \
  openroad -no_init -no_splash -exit "$here/pnr_sta.tcl" > "$out/sta/sta.log" 2>&1 \
  || { tail -n 20 "$out/sta/sta.log"; fail "OpenROAD checks, log $out/sta/sta.log"; }
grep -q '^pnr_sta: done' "$out/sta/sta.log" || fail "OpenROAD checks stopped early, log $out/sta/sta.log"
if grep -nE '^(Error|\[ERROR)' "$out/sta/sta.log"; then
  fail "OpenROAD reported the errors above"
fi

# Summary, which fails on unrouted nets, routing violations, negative slack, missing
# parasitics, an SDC that is not the project's, or a missing section
python3 "$here/pnr_report.py" --unit "$unit" --sta "$out/sta" --route-log "$logs/5_2_route.log" \
  --drc "$reports/5_route_drc.rpt" --wall "$out/wall_seconds" --project-sdc "$here/bmb_tcspc.sdc" \
  --out "$out/pnr_report.txt" \
  || fail "report $out/pnr_report.txt"
echo "pnr $unit: clean, report $out/pnr_report.txt"
