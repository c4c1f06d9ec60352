#!/usr/bin/env bash
# Run every SymbiYosys proof of the block: dv/formal/run.sh <build folder>
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build folder>" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
task_limit=${FORMAL_TASK_TIMEOUT:-900}
# proofs run at a time, each on one core
task_jobs=${FORMAL_JOBS:-1}
passed=0
failed=0

# abc hangs with a long TMPDIR or no TERM
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# The funnel is proven with four-word FIFOs, the smallest that holds a
# four-word record, and the product's 29-bit loss counts (TAIL). Every other
# definition is the product one.
mkdir -p "$build/proof_size"
sed -e 's/^\(localparam integer ND_FIFO_WORDS = \)[0-9]*;/\14;/' \
  "$root/rtl/include/nd_defs.vh" >"$build/proof_size/nd_defs.vh"
if ! grep -q '^localparam integer ND_FIFO_WORDS = 4;$' "$build/proof_size/nd_defs.vh"; then
  echo "FAIL proof size: ND_FIFO_WORDS not found in rtl/include/nd_defs.vh"
  exit 1
fi

# option of one task, from the configuration sby wrote for it
task_option() {
  sed -n "s/^$2 *\([a-z0-9_]*\).*/\1/p" "$1/config.sby" 2>/dev/null | head -n 1
}

# Proves one task and leaves its table line in <name>_<task>.result
run_task() {
  local name=$1 task=$2
  local log="$build/${name}_$task.log"
  local folder="$build/$name/$task"
  local work="$folder/${name}_$task"
  local start code seconds mode depth engine reason result
  start=$(date +%s)
  (cd "$folder" && timeout "$task_limit" sby -f "$name.sby" "$task" >"$log" 2>&1)
  code=$?
  seconds=$(($(date +%s) - start))

  mode=$(task_option "$work" mode)
  depth=$(task_option "$work" depth)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$work/config.sby" 2>/dev/null | awk '{print $1}')
  [ -n "$mode" ] || mode="?"
  if [ -z "$depth" ]; then
    # abc pdr proofs are unbounded and take no depth
    if [ "$engine" = "abc" ]; then depth="-"; else depth="?"; fi
  fi

  reason=""
  if [ $code -eq 124 ]; then
    result=FAIL
    reason="undecided, stopped after $task_limit s"
  elif grep -q "DONE (PASS" "$log"; then
    result=PASS
  elif grep -q "returned FAIL for induction" "$log"; then
    result=FAIL
    reason="undecided, induction step fails $(grep -o 'failed assertion [^ ]*' "$log" | head -n 1)"
  elif grep -q "DONE (UNKNOWN\|DONE (TIMEOUT" "$log"; then
    result=FAIL
    reason="undecided"
  elif grep -q "DONE (FAIL" "$log"; then
    result=FAIL
    reason="$(grep -o 'failed assertion [^ ]*\|unreached cover statement [^ ]*' "$log" | head -n 1)"
  else
    result=FAIL
    reason="no result in ${name}_$task.log"
  fi

  printf '%-32s %-6s %-6s %-5s %5d s  %s\n' "$name/$task" "$mode" "$depth" "$result" "$seconds" "$reason" \
    >"$build/${name}_$task.result"
}

order=()
failed_items=()
for sby_file in "$here"/*.sby; do
  name=$(basename "$sby_file" .sby)

  # a task line may carry tags after the task name
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^$' | awk '{print $1}')
  for task in $tasks; do
    rm -f "$build/${name}_$task.result"

    # Every task runs in a folder of its own with its own .sby copy. Tasks
    # started from one .sby file share sby's status.sqlite, and sby -f deletes
    # that file whenever no WAL file lies beside it, which can be while a
    # neighbour is still opening it.
    rm -rf "${build:?}/$name/$task"
    mkdir -p "$build/$name/$task"

    # repository paths become absolute, proof_size/ stays in the build folder
    sed -e "s#^\.\./\.\./#$root/#" \
      -e "s#^\([a-z_]*_formal\.sv\)\$#$here/\1#" \
      -e "s#^\(nd_defs\.vh\) \(proof_size/\)#\1 $build/\2#" \
      "$sby_file" >"$build/$name/$task/$name.sby"

    while [ "$(jobs -rp | wc -l)" -ge "$task_jobs" ]; do
      wait -n
    done
    run_task "$name" "$task" &
    order+=("${name}_$task")
  done
done
wait

# table in the order of the files and their tasks
for item in "${order[@]}"; do
  if [ -f "$build/$item.result" ]; then
    cat "$build/$item.result"
  else
    printf '%-32s %-6s %-6s %-5s %5s    %s\n' "$item" "?" "?" "FAIL" "-" "no result"
  fi
  if [ "$(awk '{print $4}' "$build/$item.result" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failed_items+=("$item")
  fi
done

# the end of each failed task's log, so that a run whose logs are gone still shows why
for item in "${failed_items[@]}"; do
  echo "-- last lines of $item.log"
  tail -n 15 "$build/$item.log" 2>/dev/null || echo "no log"
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
