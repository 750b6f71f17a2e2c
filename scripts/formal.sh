#!/usr/bin/env bash
# symbiyosys proofs of dv/formal, every task of every .sby, two at a time, each within its own
# time limit; only a proven task passes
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

# wall-time limit of each task in seconds, a few times its time on a loaded machine; a task
# without one fails
declare -A limit=(
  [bias_contexts]=120
  [bias_flip_banks8]=300
  [bias_flip_table8]=120
  [credit_counter_max5]=60
  [credit_counter_max7]=60
  [fifo_depth3]=60
  [fifo_depth4]=60
  [fill_buf_fills3]=120
  [host_agent_h_build]=180
  [host_agent_d_build]=180
  [mshr_h_build]=120
  [mshr_d_build]=300
  [port_order_range]=120
  [port_order_tables]=180
  [port_rrob_slots2]=120
  [port_rrob_slots3]=900
  [port_wrob_bursts2]=180
  [rr_arb_n3]=60
  [rr_arb_n4]=60
  [victim_buf_h_build]=300
  [victim_buf_d_build]=300
  [wait_buf_waits4]=1200
)

# one proof task; an engine that runs past its limit leaves the proof undecided, which fails
run_task() {
  local proof=$1 task=$2 seconds=$3 dir=$out/${1}_$2 TIMEFORMAT='%0R s, %0U s cpu'
  { time (cd dv/formal && timeout "$seconds" sby -f -d "$dir" "$proof.sby" "$task" > "$dir.log" 2>&1
    echo $? > "$dir.rc"); } 2> "$dir.time"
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

runs=()
for pair in "${pairs[@]}"; do
  read -r proof task <<< "$pair"
  rm -rf "$out/${proof}_$task" "$out/${proof}_$task".{log,time,rc}
  [ -n "${limit[${proof}_$task]:-}" ] && runs+=("$pair ${limit[${proof}_$task]}")
done

start=$(date +%s)
[ ${#runs[@]} -gt 0 ] && printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1" "$2"'

passed=0
failed=0
for pair in "${pairs[@]}"; do
  read -r proof task <<< "$pair"
  dir=$out/${proof}_$task
  status=$(cat "$dir/status" 2> /dev/null | awk '{print $1}')
  took=$(cat "$dir.time" 2> /dev/null)
  if [ -z "${limit[${proof}_$task]:-}" ]; then
    echo "FAIL $proof $task (no time limit in $0)"
    failed=$((failed + 1))
  elif [ "$(cat "$dir.rc" 2> /dev/null)" = 124 ]; then
    echo "FAIL $proof $task (timed out after ${limit[${proof}_$task]} s, see $dir.log)"
    failed=$((failed + 1))
  elif [ "$status" = PASS ]; then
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
