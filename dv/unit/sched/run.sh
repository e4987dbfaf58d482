#!/usr/bin/env bash
# Unit test of qlb_sched, full and small builds.
# Usage: dv/unit/sched/run.sh [build_dir]
set -euo pipefail
cd "$(dirname "$0")/../../.."
OUT=${1:-build/sched}
RTL="rtl/pkg/qlb_pkg.sv rtl/common/qlb_fifo.sv rtl/common/qlb_ram_1r1w.sv
  rtl/units/qlb_sched_pkg.sv rtl/units/qlb_sched_cmd.sv rtl/units/qlb_sched_strike.sv
  rtl/units/qlb_sched_owner.sv rtl/units/qlb_sched_union.sv rtl/units/qlb_sched_cand.sv
  rtl/units/qlb_sched_pick.sv rtl/units/qlb_sched_scan.sv
  rtl/units/qlb_sched_disp.sv rtl/units/qlb_sched.sv"
TB=dv/unit/sched/tb_sched.sv
rc=0
# UNIT_SIZES picks the builds, for example small alone. The full size spends its
# run in the scheduler's per-cycle logic, which takes minutes at -O0, so its fast
# code is built at -O1. The small size runs in about a second and stays at -O0,
# because the deliberate test bugs rebuild it.
for build in ${UNIT_SIZES:-full small}; do
  def=""
  opt=-O1
  [ "$build" = small ] && def="-DQLB_SMALL" && opt=-O0
  dir=$OUT/tb_$build
  mkdir -p "$dir"
  verilator --binary --timing --assert --timescale 1ns/1ps -j "${BUILD_JOBS:-0}" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style $def \
    -Mdir "$dir" --top-module tb_sched -o tb $RTL $TB >"$dir/build.log" 2>&1 \
    || { echo "build failed ($build), see $dir/build.log"; tail -20 "$dir/build.log"; exit 1; }
  echo "== $build"
  "$dir/tb" | tee "$dir/run.log" | grep -v '^- ' || true
  grep -q ' 0 failed' "$dir/run.log" || rc=1
done
dv/unit/sched/run_pick.sh "$OUT/pick" || rc=1
exit $rc
