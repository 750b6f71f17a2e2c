#!/usr/bin/env bash
# symbiyosys proofs of dv/formal, every task of every .sby, two at a time; only a proven task
# passes
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

out=$PWD/build/formal
jobs=${SEA_FORMAL_JOBS:-2}
mkdir -p "$out"

if ! command -v sby > /dev/null; then
  echo "FAIL sby is not on PATH"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

# one proof task; an engine that runs past the limit leaves the proof undecided, which fails
run_task() {
  local proof=$1 task=$2 dir=$out/${1}_$2 TIMEFORMAT='%0R s, %0U s cpu'
  { time (cd dv/formal && timeout 900 sby -f -d "$dir" "$proof.sby" "$task" > "$dir.log" 2>&1); } \
    2> "$dir.time"
}
export -f run_task
export out

pairs=()
for file in dv/formal/*.sby; do
  proof=$(basename "$file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$file")
  for task in $tasks; do
    pairs+=("$proof $task")
  done
done

start=$(date +%s)
printf '%s\n' "${pairs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"'

passed=0
failed=0
for pair in "${pairs[@]}"; do
  read -r proof task <<< "$pair"
  dir=$out/${proof}_$task
  status=$(cat "$dir/status" 2> /dev/null | awk '{print $1}')
  took=$(cat "$dir.time" 2> /dev/null)
  if [ "$status" = PASS ]; then
    echo "PASS $proof $task (${took:-no time})"
    passed=$((passed + 1))
  else
    echo "FAIL $proof $task (${status:-no status}, see $dir.log)"
    failed=$((failed + 1))
  fi
done

if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL no proof found in dv/formal"
  failed=1
fi
echo "formal: $passed passed, $failed failed in $(($(date +%s) - start)) s with $jobs jobs"
[ "$failed" -eq 0 ]
