#!/usr/bin/env bash
# Unit test of qlb_order_table, full, small and reduced builds, from random initial state.
set -euo pipefail
cd "$(dirname "$0")/../../.."
OUT=${1:-build/order_table}
RTL="rtl/pkg/qlb_pkg.sv rtl/common/qlb_ram_1r1w.sv rtl/units/qlb_ot_pkg.sv rtl/units/qlb_ot_cam.sv
  rtl/units/qlb_ot_output.sv rtl/units/qlb_ot_slides.sv rtl/units/qlb_ot_addq.sv rtl/units/qlb_ot_walk.sv
  rtl/units/qlb_ot_rows.sv rtl/units/qlb_order_table.sv"
TB=dv/unit/order_table/tb_order_table.sv

# The model's associative arrays are library code that runs slowly without
# optimization, so the testbench is built at -O1 rather than -O0. The checker
# block is split into functions of at most 3,000 statements, because GCC takes
# far longer on one very large function.
OPT="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# BUILD
# UNIT_SIZES picks the builds, for example small alone, and BUILD_JOBS the
# compile jobs of each (all cores when unset)
sizes=${UNIT_SIZES:-full small reduced}
pids=()
for build in $sizes; do
  def=""
  [ "$build" = small ] && def="-DQLB_SMALL"
  [ "$build" = reduced ] && def="-DQLB_REDUCED"
  dir=$OUT/tb_$build
  mkdir -p "$dir"
  verilator --binary --timing --assert --x-assign unique --x-initial unique --build-jobs "${BUILD_JOBS:-0}" \
    --output-split-cfuncs 3000 -MAKEFLAGS "$OPT" -Wno-fatal -Wno-lint -Wno-style $def -Mdir "$dir" --top-module tb_order_table \
    -o tb $RTL $TB >"$dir/build.log" 2>&1 &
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
# The full size runs its four parts side by side, each from reset with its
# own checks. The small and reduced sizes run them in one sequence.
runs=""
[[ " $sizes " == *" full "* ]] && runs="full:events full:slides full:full_walk full:epoch_wrap"
[[ " $sizes " == *" small "* ]] && runs="$runs small:all"
[[ " $sizes " == *" reduced "* ]] && runs="$runs reduced:all"
pids=()
for run in $runs; do
  build=${run%:*}
  part=${run#*:}
  "$OUT/tb_$build/tb" +part="$part" +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
    >"$OUT/tb_$build/$part.log" 2>&1 &
  pids+=($!)
done
for run in $runs; do
  build=${run%:*}
  part=${run#*:}
  code=0
  wait "${pids[0]}" || code=$?
  pids=("${pids[@]:1}")
  echo "== $build $part"
  cat "$OUT/tb_$build/$part.log"
  if [ $code -ne 0 ]; then
    echo "$build $part: exit code $code"
    rc=1
  fi
done
exit $rc
