#!/usr/bin/env bash
# Unit test of qlb_ot_addq, full, small and reduced builds, from random initial state.
set -euo pipefail
cd "$(dirname "$0")/../../.."
OUT=${1:-build/ot_addq}
RTL="rtl/pkg/qlb_pkg.sv rtl/units/qlb_ot_pkg.sv rtl/units/qlb_ot_addq.sv"
TB=dv/unit/ot_addq/tb_ot_addq.sv

# BUILD
# The reduced size has its own queue depth. UNIT_SIZES picks the builds.
sizes=${UNIT_SIZES:-full small reduced}
pids=()
for build in $sizes; do
  def=""
  [ "$build" = small ] && def="-DQLB_SMALL"
  [ "$build" = reduced ] && def="-DQLB_REDUCED"
  dir=$OUT/tb_$build
  mkdir -p "$dir"
  verilator --binary --timing --assert --x-assign unique --x-initial unique --build-jobs 1 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style $def \
    -Mdir "$dir" --top-module tb_ot_addq -o tb $RTL $TB >"$dir/build.log" 2>&1 &
  pids+=($!)
done
rc=0
for build in $sizes; do
  if ! wait "${pids[0]}"; then
    echo "build failed ($build), see $OUT/tb_$build/build.log"
    tail -20 "$OUT/tb_$build/build.log"
    rc=1
  fi
  pids=("${pids[@]:1}")
done
[ $rc -eq 0 ] || exit 1

# RUN
for build in $sizes; do
  dir=$OUT/tb_$build
  echo "== $build"
  code=0
  "$dir/tb" +seed=1 +verilator+seed+1 +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || code=$?
  cat "$dir/run.log"
  if [ $code -ne 0 ]; then
    echo "$build: exit code $code"
    rc=1
  fi
  grep -q ' 0 failed' "$dir/run.log" || rc=1
done
exit $rc
