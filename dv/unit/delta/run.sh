#!/bin/bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/delta}
mkdir -p "$build"
cd "$build"

rtl=(pkg/qlb_pkg.sv common/qlb_fifo.sv common/qlb_ram_1r1w.sv units/qlb_mult_bw.sv
  units/qlb_cdf_table.sv units/qlb_delta_cdf.sv units/qlb_delta_filter.sv
  units/qlb_delta_lane.sv units/qlb_delta.sv)
sources=("${rtl[@]/#/$root/rtl/}")
flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "${BUILD_JOBS:-4}")

verilator "${flags[@]}" -o tb_mult_bw --Mdir obj_mult --top-module tb_mult_bw \
  "$root/rtl/units/qlb_mult_bw.sv" "$root/dv/unit/delta/tb_mult_bw.sv" > build_mult.log
./obj_mult/tb_mult_bw | grep -E "passed|FAIL"

# UNIT_SIZES picks the builds, for example small alone
for size in ${UNIT_SIZES:-full small}; do
  defines=()
  strikes=4096 books=16 block=16 dispatches=20000
  if [ "$size" = small ]; then
    defines=(-DQLB_SMALL)
    strikes=8 books=2 block=4 dispatches=10000
  fi
  python3 "$root/dv/unit/delta/gen_delta_vectors.py" --strikes $strikes --books $books \
    --block-strikes $block --dispatches $dispatches --seed 1 --out "$size.vec"
  verilator "${flags[@]}" "${defines[@]}" -o tb_delta --Mdir "obj_$size" --top-module tb_delta \
    "${sources[@]}" "$root/dv/unit/delta/tb_delta.sv" > "build_$size.log"
  "./obj_$size/tb_delta" +vectors="$size.vec" | grep -E "tb_delta:|passed|FAIL"
done
