#!/bin/sh
# =============================================================================
# run.sh : translate, build and run the ordering models
# =============================================================================

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model-check"
limit=300
status=0

mkdir -p "$build"

for name in ordering_msg ordering_pipe; do
  log="$build/$name.log"

  # Murphi to C
  if ! rumur --deadlock-detection stuck --output "$build/$name.c" "$root/model/$name.m" >"$log" 2>&1; then
    echo "$name: FAIL, rumur did not translate the model, see build/model-check/$name.log"
    status=1
    continue
  fi

  # -march=native is avoided on purpose, gcc 12 miscompiles under it on some hosts
  if ! gcc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "$name: FAIL, gcc did not build the verifier, see build/model-check/$name.log"
    status=1
    continue
  fi

  # check, five minutes at most
  start=$(date +%s)
  timeout "$limit" "$build/$name" >>"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  result=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed 's/^[[:space:]]*//; s/ in [0-9]*s\.$//')

  if [ "$rc" -eq 124 ]; then
    echo "$name: FAIL, no result within ${limit} s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$log"; then
    echo "$name: FAIL after ${seconds} s, see build/model-check/$name.log"
    status=1
  else
    echo "$name: pass, ${result}, ${seconds} s"
  fi
done

exit "$status"
