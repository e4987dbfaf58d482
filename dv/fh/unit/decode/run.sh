#!/usr/bin/env bash
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=$(mkdir -p "${1:?usage: run.sh BUILD_DIR}" && cd "$1" && pwd)
seed=20241

rtl=$root/rtl/fh/qlb_fh_decode.sv
[ -f "$rtl" ] || { echo "build failed: no qlb_fh_decode"; echo "0 passed, 1 failed"; exit 1; }

# BUILD
if ! verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --build-jobs "${BUILD_JOBS:-2}" -Mdir "$build/obj" --top-module tb_fh_decode -o tb \
    "$here/tb_fh_decode.vlt" \
    -y "$root/rtl/common" "$root/rtl/fh/qlb_fh_pkg.sv" \
    "$rtl" "$here/tb_fh_decode.sv" >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# CASES
cases="types:1 random:2 random:3 random:4 long:5 skips:6 stall:7 base_feed:8 feed_stall:10 rate:9 rate_add:11 rate_mix:12 hold:13"
passed=0
failed=0
for entry in $cases; do
  name=${entry%%:*}
  offset=${entry##*:}
  tag=${name}_${offset}
  if ! python3 "$here/gen_decode.py" "$name" $((seed + offset)) "$build/$tag.txt"; then
    echo "$tag ERROR (generator)"
    failed=$((failed + 1))
    continue
  fi
  timeout 600 "$build/obj/tb" +case="$build/$tag.txt" +verilator+rand+reset+2 \
    +verilator+seed+$((seed + offset)) >"$build/$tag.log" 2>&1
  status=$?
  grep '^measure ' "$build/$tag.log"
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
