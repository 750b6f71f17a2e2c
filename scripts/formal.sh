#!/usr/bin/env bash
# symbiyosys proofs of dv/formal, every task of every .sby; only a proven task passes
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

out=$PWD/build/formal
mkdir -p "$out"
passed=0
failed=0

if ! command -v sby > /dev/null; then
  echo "FAIL sby is not on PATH"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

for file in dv/formal/*.sby; do
  proof=$(basename "$file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$file")
  for task in $tasks; do
    dir=$out/${proof}_$task
    # an engine that runs past the limit leaves the proof undecided, which fails
    (cd dv/formal && timeout 900 sby -f -d "$dir" "$proof.sby" "$task" > "$dir.log" 2>&1)
    status=$(cat "$dir/status" 2> /dev/null | awk '{print $1}')
    if [ "$status" = PASS ]; then
      echo "PASS $proof $task"
      passed=$((passed + 1))
    else
      echo "FAIL $proof $task (${status:-no status}, see $dir.log)"
      failed=$((failed + 1))
    fi
  done
done

if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL no proof found in dv/formal"
  failed=1
fi
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
