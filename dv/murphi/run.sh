#!/bin/sh
# Build and check every Murphi model of the shell.
# Usage: dv/murphi/run.sh [build folder]
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/murphi}
mkdir -p "$build"
status=0

for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  log="$build/$name.log"
  if ! rumur --deadlock-detection off --output "$build/$name.c" "$model" ||
     ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "FAIL $name (build)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout 300 "$build/$name" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' "$log" | tail -n 1)

  if [ $rc -eq 124 ]; then
    echo "FAIL $name (over five minutes)"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$log"; then
    echo "FAIL $name (see $log)"
    status=1
  else
    echo "PASS $name: ${states:-?} states in ${seconds} s"
  fi
done

exit $status
