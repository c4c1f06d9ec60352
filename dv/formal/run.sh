#!/bin/sh
# Run every SymbiYosys proof of the block.
# Usage: dv/formal/run.sh <build folder>
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build folder>" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
status=0

# abc hangs with a long TMPDIR or no TERM
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

for sby_file in "$here"/*.sby; do
  name=$(basename "$sby_file" .sby)
  cp "$sby_file" "$build/$name.sby"
  # paths in the .sby are relative to this folder
  sed -i "s#^\.\./#$here/../#; s#^\([a-z_]*_formal\.sv\)\$#$here/\1#" "$build/$name.sby"
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$build/$name.sby" | grep -v '^\[' | grep -v '^$')
  for task in $tasks; do
    (cd "$build" && sby -f "$name.sby" "$task" >"${name}_$task.log" 2>&1)
    log="$build/${name}_$task.log"
    if grep -q "DONE (PASS" "$log"; then
      echo "PASS $name $task"
    elif grep -q "DONE (TIMEOUT" "$log"; then
      echo "FAIL $name $task (timeout, undecided)"
      status=1
    else
      echo "FAIL $name $task ($(grep -o 'failed assertion [^ ]*\|DONE ([A-Z]*' "$log" | head -n 1))"
      status=1
    fi
  done
done

exit $status
