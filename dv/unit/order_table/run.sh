#!/usr/bin/env bash
# Unit test of qlb_order_table, full and small builds, from random initial state.
set -euo pipefail
cd "$(dirname "$0")/../../.."
OUT=${1:-build/order_table}
RTL="rtl/pkg/qlb_pkg.sv rtl/common/qlb_ram_1r1w.sv rtl/units/qlb_ot_pkg.sv rtl/units/qlb_ot_cam.sv
  rtl/units/qlb_ot_output.sv rtl/units/qlb_ot_slides.sv rtl/units/qlb_ot_addq.sv rtl/units/qlb_ot_walk.sv
  rtl/units/qlb_order_table.sv"
TB=dv/unit/order_table/tb_order_table.sv
for build in full small; do
  def=""
  [ "$build" = small ] && def="-DQLB_SMALL"
  dir=$OUT/tb_$build
  mkdir -p "$dir"
  verilator --binary --timing --assert --x-assign unique --x-initial unique --build-jobs 4 \
    -Wno-fatal -Wno-lint -Wno-style $def -Mdir "$dir" --top-module tb_order_table -o tb $RTL $TB \
    >"$dir/build.log" 2>&1 || { echo "build failed ($build), see $dir/build.log"; tail -20 "$dir/build.log"; exit 1; }
  echo "== $build"
  "$dir/tb" +seed=1 +verilator+seed+1 +verilator+rand+reset+2
done
