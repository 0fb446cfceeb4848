#!/usr/bin/env bash
# Build and run the Murphi models; fail on any error or a run past five minutes.
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=$(realpath -m "${1:-build/model}")
mkdir -p "$build"
status=0

for model in ldsp_bankword ldsp_pipeline; do
  log=$build/$model.log
  if ! rumur --threads 2 --output "$build/$model.c" "$here/$model.m" > "$log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL $model (build)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout 300 "$build/$model" >> "$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states' "$log" | tail -1)
  if [ $rc -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "PASS $model ($states, ${seconds} s)"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $model (over 300 s)"
    status=1
  else
    echo "FAIL $model (see $log)"
    grep -E 'failed|deadlock|rror' "$log" | head -3
    status=1
  fi
done

exit $status
