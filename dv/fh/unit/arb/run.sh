#!/usr/bin/env bash
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=$(mkdir -p "${1:?usage: run.sh BUILD_DIR}" && cd "$1" && pwd)
seed=7341

# UNITS UNDER TEST
units=""
for unit in qlb_fh_arb qlb_fh_recover; do
  file=$root/rtl/fh/$unit.sv
  if [ ! -f "$file" ]; then
    echo "build failed: no $unit"
    echo "0 passed, 1 failed"
    exit 1
  fi
  units="$units $file"
done

# BUILD
if ! verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --build-jobs "${BUILD_JOBS:-2}" -Mdir "$build/obj" --top-module tb_fh_arb -o tb \
    "$here/tb_fh_arb.vlt" \
    -y "$root/rtl/common" "$root/rtl/fh/qlb_fh_pkg.sv" \
    $units "$here/tb_fh_arb.sv" >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# CASES
cases="fh1:1 fh1_twice:2 fh2:3 fh2_plain:4 fh4_words:5 fh4_desc:6 fh4_stall:7 fh5:8
  single_line:9 no_recover:10 retries_out:11 partial:12 straddle:13 late_race:14
  queue_full:15 gap_end:16 chunks:17 fh4_line_b:18 wait_restart:19 no_retry:20
  m1_pending_loss:41 m2_resync_floor:42 m3_empty_loss:43 skips_stalled:44
  random:21 random:22 random:23 random:24 random:25 random:26
  random_loose:31 random_loose:32 random_loose:33 random_loose:34"
passed=0
failed=0
for entry in $cases; do
  name=${entry%%:*}
  offset=${entry##*:}
  tag=${name}_${offset}
  if ! python3 "$here/gen_arb.py" "$name" $((seed + offset)) "$build/$tag.txt"; then
    echo "$tag ERROR (generator)"
    failed=$((failed + 1))
    continue
  fi
  timeout 600 "$build/obj/tb" +case="$build/$tag.txt" +verilator+rand+reset+2 \
    +verilator+seed+$((seed + offset)) >"$build/$tag.log" 2>&1
  status=$?
  # A run with no verdict of its own, such as a time-out or a crash, is an error and not a failure
  if [ $status -eq 0 ] && grep -q '^RESULT pass' "$build/$tag.log"; then
    echo "$tag PASS $(grep '^RESULT' "$build/$tag.log" | cut -d' ' -f5-)"
    passed=$((passed + 1))
  else
    if [ $status -eq 124 ]; then
      echo "$tag ERROR (wall-clock time-out)"
    elif grep -q -E '^RESULT fail|Assertion failed' "$build/$tag.log"; then
      echo "$tag FAIL (exit $status)"
    else
      echo "$tag ERROR (exit $status, no result)"
    fi
    grep -m 5 -E 'ERROR|RESULT|Assertion|%Error' "$build/$tag.log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
