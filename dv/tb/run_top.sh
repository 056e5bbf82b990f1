#!/bin/sh
# Runs one top-level test and judges it by its PASS line: run_top.sh LABEL BINARY TEST LOG [plusargs]
# KNOWN_FAIL lists labels whose failure is reported but not counted, with KNOWN_REASON the
# reason of this label; CHECK is an optional command that must also pass after the simulation.
label=$1
binary=$2
test=$3
log=$4
shift 4

known=0
for name in $KNOWN_FAIL; do
  if [ "$name" = "$label" ]; then
    known=1
  fi
done

verdict() {
  echo "FAIL $label: $1"
  if [ $known = 1 ]; then
    echo "KNOWN FAIL $label: ${KNOWN_REASON:-no reason given} (listed in TB_TOP_KNOWN_FAIL, not counted)"
    exit 0
  fi
  exit 1
}

if [ ! -x "$binary" ]; then
  verdict "no simulator binary $binary"
fi
start=$(date +%s)
"$binary" +TEST="$test" "$@" > "$log" 2>&1
status=$?
echo "TIME $label $(( $(date +%s) - start )) s"
grep -E '^(TEST|FIGURE|COVER|TB ERROR|PASS|FAIL)' "$log" | head -80
if [ $status -ne 0 ] || ! grep -q "^PASS $test\$" "$log"; then
  grep -E '%Error|%Fatal|Assertion' "$log" | head -10
  verdict "exit $status, log $log"
fi
if [ -n "$CHECK" ] && ! sh -c "$CHECK"; then
  verdict "check failed: $CHECK"
fi
if [ $known = 1 ]; then
  echo "PASS $label, although listed in TB_TOP_KNOWN_FAIL (${KNOWN_REASON:-no reason given}): take it off the list"
  exit 0
fi
echo "PASS $label"
exit 0
