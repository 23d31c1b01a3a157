#!/usr/bin/env bash
# Usage: dv/unit/tune_meas/run.sh [large|small] [output folder]
set -u
cd "$(dirname "$0")/../../.."

build=${1:-large}
out=${2:-${TMPDIR:-/tmp}/tvr_tune_meas_unit_${build}}
case "$build" in
  large) define="" ;;
  small) define="+define+TVR_BUILD_SMALL" ;;
  *) echo "TEST FAILED: unknown build $build"; exit 1 ;;
esac
mkdir -p "$out"

if ! verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 2 \
  $define -f dv/unit/tune_meas/tb.f --top-module tb_tune_meas -Mdir "$out/obj" \
  -o tb_tune_meas >"$out/build.log" 2>&1; then
  tail -20 "$out/build.log"
  echo "TEST FAILED: verilator build"
  exit 1
fi

"$out/obj/tb_tune_meas" +verilator+rand+reset+2 +verilator+seed+"${SEED:-1}" >"$out/sim.log" 2>&1
rc=$?
grep -v '^TEST ' "$out/sim.log"
result=$(grep '^TEST ' "$out/sim.log" | tail -1)
if [ $rc -eq 0 ] && [ "$result" = "TEST PASSED" ]; then
  echo "TEST PASSED"
  exit 0
fi
if [ -n "$result" ] && [ "$result" != "TEST PASSED" ]; then
  echo "$result"
else
  echo "TEST FAILED: simulation stopped with exit code $rc"
fi
exit 1
