#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
verilator=${VERILATOR:-verilator}
python=${PYTHON:-python3}
cases="fh_sys fh_sys_silent"
seeds="1 2"  # +verilator+seed of each run of a case
time_limit=1200  # seconds of one run

passed=0
failed=0

# A step that cannot run fails every run
give_up() {
  echo "$1"
  set -- $cases
  local count=$#
  set -- $seeds
  echo "0 passed, $((count * $#)) failed"
  exit 1
}

# DESIGN AND TESTBENCH FILES
# qlb_top's list comes first, and the feed handler's adds what it does not hold.
# Units that its list does not name yet are found by module name.
rtl_files() {
  for list in "$root/rtl/qlb.f" "$root/rtl/qlb_fh.f"; do
    grep -v '^\s*\(#\|//\|$\)' "$list" | sed "s|^|$root/rtl/|"
  done | awk '!seen[$0]++'
}

tb_files="$root/dv/fh/tb/qlb_fh_tb_pkg.sv $root/dv/fh/tb/qlb_fh_tb_line.sv
  $root/dv/fh/tb/qlb_fh_tb_host.sv $root/dv/fh/tb/qlb_fh_tb_check.sv $root/dv/fh/tb/qlb_fh_tb_assert.sv
  $root/dv/tb/qlb_tb_pkg.sv $root/dv/tb/qlb_tb_host.sv $root/dv/tb/qlb_tb_consumer.sv
  $root/dv/tb/qlb_tb_lvl_check.sv $root/dv/tb/qlb_tb_dlt_check.sv $here/qlb_fh_sys_tb.sv"

# CASE
rm -rf "$build/cases"
mkdir -p "$build/cases" "$build/logs"
if ! $python "$here/gen_sys_case.py" --out "$build/cases" > "$build/gen.log" 2>&1; then
  tail -20 "$build/gen.log"
  give_up "fh-sys: the case generator failed, see $build/gen.log"
fi
cat "$build/gen.log"

# BUILD
command -v "$verilator" > /dev/null || give_up "fh-sys: $verilator not found"
if ! $verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --top-module qlb_fh_sys_tb --output-split-cfuncs 3000 --build-jobs 2 \
    -DQLB_REDUCED -Mdir "$build/obj" -o Vqlb_fh_sys_tb "$here/qlb_fh_sys_tb.vlt" \
    -y "$root/rtl/fh" -y "$root/rtl/common" $(rtl_files) $tb_files > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  give_up "fh-sys: build failed, see $build/build.log"
fi

# RUNS
for case_name in $cases; do
  for seed in $seeds; do
    log="$build/logs/${case_name}_seed$seed.log"
    timeout "$time_limit" "$build/obj/Vqlb_fh_sys_tb" +case=$case_name +cases="$build/cases" \
      +verilator+rand+reset+2 +verilator+seed+$seed > "$log" 2>&1
    status=$?
    if [ $status -eq 0 ] && grep -q "^RESULT PASS $case_name\$" "$log" && ! grep -q '^FAIL' "$log"; then
      echo "pass $case_name seed $seed ($(grep -m1 '^cycles' "$log"), $(grep -m1 '^figure ev_stall' "$log"))"
      passed=$((passed + 1))
    else
      reason=$(grep -m1 -A2 '^FAIL\|%Error\|Assertion failed' "$log" | tr '\n' ' ')
      [ $status -eq 124 ] && reason="time limit of $time_limit s. $reason"
      echo "fail $case_name seed $seed: ${reason:-no RESULT line} (log $log)"
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
