#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../../build/murphi}
limit=300
threads=2
status=0

if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL: rumur is not installed (Debian package rumur)"
  exit 1
fi
if ! command -v cc >/dev/null 2>&1; then
  echo "FAIL: no C compiler"
  exit 1
fi
mkdir -p "$build" || exit 1

for name in abx_cache_msg abx_cache_pipe; do
  model=$here/$name.m
  log=$build/$name.log
  if [ ! -f "$model" ]; then
    echo "$name: FAIL (model missing)"
    status=1
    continue
  fi

  if ! rumur --quiet --deadlock-detection stuck --threads "$threads" --pack-state off \
      --output "$build/$name.c" "$model" >"$log" 2>&1; then
    echo "$name: FAIL (rumur could not translate the model, see $log)"
    status=1
    continue
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "$name: FAIL (verifier did not compile, see $log)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    verdict="FAIL (ran past ${limit} s)"
  elif [ "$rc" -ne 0 ]; then
    verdict="FAIL (exit $rc, see $log)"
  elif ! grep -q 'No error found' "$log"; then
    verdict="FAIL (no verdict in $log)"
  elif [ -z "$states" ]; then
    verdict="FAIL (no state count in $log)"
  else
    verdict="PASS"
  fi
  case $verdict in
    PASS) ;;
    *) status=1 ;;
  esac
  echo "$name: ${states:-?} states, ${seconds} s, $verdict"
done

exit "$status"
