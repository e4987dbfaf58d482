#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."
OUT=${1:-build/ingress_cfg}
RTL="rtl/pkg/qlb_pkg.sv rtl/common/qlb_fifo.sv rtl/units/qlb_ingress.sv rtl/units/qlb_cfg.sv"
TB=dv/unit/ingress_cfg/tb_ingress_cfg.sv
rc=0
# UNIT_SIZES picks the builds, for example small alone
for build in ${UNIT_SIZES:-full small}; do
  def=""
  [ "$build" = small ] && def="-DQLB_SMALL"
  dir=$OUT/tb_$build
  mkdir -p "$dir"
  verilator --binary --timing --assert --build-jobs "${BUILD_JOBS:-0}" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style $def \
    -Mdir "$dir" --top-module tb_ingress_cfg -o tb $RTL $TB >"$dir/build.log" 2>&1 \
    || { echo "build failed ($build), see $dir/build.log"; tail -20 "$dir/build.log"; exit 1; }
  echo "== $build"
  "$dir/tb" >"$dir/run.log" 2>&1 || rc=1
  grep -v '^- ' "$dir/run.log" || true
  grep -q ' 0 failed' "$dir/run.log" || rc=1
done
exit $rc
