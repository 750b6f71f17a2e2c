#!/usr/bin/env bash
# usage: scripts/test.sh [--regress]
# unit and top-level tests in parallel; each runner ends with "<name>: N passed, M failed"
set -uo pipefail
cd "$(dirname "$0")/.."

list=ci
out=build/test
if [ "${1:-}" = --regress ]; then
  list=regress
  out=build/regress
fi
export TOP_LIST=$list
mkdir -p "$out"
rm -f "$out"/*.txt

# the runners with the longest builds and runs first
runners=()
for corner in h_large d_large d_default h_default; do
  runners+=("dv/run_top.sh $corner")
done
runners+=("dv/unit/bank/run.sh")
for corner in d_small h_small h_b8p8m8; do
  runners+=("dv/run_top.sh $corner")
done
# the other two 8-mshr corners build a whole top for a few tests that h_b8p8m8 and h_small
# repeat, so they run in make regress only
if [ "$list" = regress ]; then
  for corner in h_b8m8 h_m8; do
    runners+=("dv/run_top.sh $corner")
  done
fi
for script in dv/unit/*/run.sh; do
  [ "$script" = dv/unit/bank/run.sh ] && continue
  [ -x "$script" ] && runners+=("$script")
done
runners+=("dv/tb/host/selftest/run.sh")
runners+=("dv/tb/devmem/selftest/run.sh")

# all runners start at once, and scripts/mem_gate.sh holds their compiles (memory and make jobs)
# and test runs (one core each) to the machine
cores=$(nproc)
export SEA_CORES=${SEA_CORES:-$cores}
export SEA_BUILD_JOBS=${SEA_BUILD_JOBS:-2}
[ "$SEA_BUILD_JOBS" -le "$SEA_CORES" ] || SEA_BUILD_JOBS=$SEA_CORES
# the largest corners set the time, so they compile with more jobs and keep more runs waiting
large_build_jobs=$((SEA_CORES / 2))
[ "$large_build_jobs" -ge "$SEA_BUILD_JOBS" ] || large_build_jobs=$SEA_BUILD_JOBS
echo "test: ${#runners[@]} runners of the $list list on $SEA_CORES cores," \
  "$large_build_jobs compile jobs at the largest corners and $SEA_BUILD_JOBS elsewhere"

started=$SECONDS
logs=()
for runner in "${runners[@]}"; do
  log="$out/$(echo "$runner" | tr ' /' '__').txt"
  logs+=("$log")
  (
    begun=$SECONDS
    case "$runner" in
      *_large) SEA_BUILD_JOBS=$large_build_jobs TOP_JOBS=$SEA_CORES $runner > "$log" 2>&1 ;;
      *_default) TOP_JOBS=$(((SEA_CORES + 1) / 2)) $runner > "$log" 2>&1 ;;
      */selftest/*) scripts/mem_gate.sh 0 --cores 1 $runner > "$log" 2>&1 ;;
      # the bank testbench runs the most tests of one runner, so it keeps more of them going
      */bank/run.sh) TOP_JOBS=$(((SEA_CORES + 1) / 2)) $runner > "$log" 2>&1 ;;
      *) TOP_JOBS=2 $runner > "$log" 2>&1 ;;
    esac
    code=$?
    # user and system time of the runner and every process it waited for; times runs in this
    # shell, because a pipe or a command substitution would give it a fresh process
    times > "$log.times"
    cpu=$(awk 'NR == 2 {
      total = 0
      for (i = 1; i <= 2; i++) {
        split($i, part, "m")
        total += part[1] * 60 + part[2]
      }
      printf "%d", total }' "$log.times")
    rm -f "$log.times"
    echo "time: $((SECONDS - begun)) s" >> "$log"
    echo "cpu: $cpu s" >> "$log"
    echo "exit: $code" >> "$log"
  ) &
  # the gate is polled, so a short pause lets the largest builds take their cores first
  sleep 0.2
done
wait

total_passed=0
total_failed=0
for log in "${logs[@]}"; do
  echo "== $(basename "$log" .txt) ($(sed -n 's/^time: //p' "$log" | tail -1)," \
    "$(sed -n 's/^cpu: //p' "$log" | tail -1) cpu)"
  grep -E "PASS|FAIL|KNOWN|figure:|passed, [0-9]+ failed|built in" "$log" | tail -60
  summary=$(grep -E "^[A-Za-z0-9_-]+: [0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
  code=$(sed -n 's/^exit: //p' "$log" | tail -1)
  if [ -z "$summary" ]; then
    echo "no summary line: counted as one failure"
    tail -20 "$log"
    total_failed=$((total_failed + 1))
    continue
  fi
  passed=$(echo "$summary" | sed -E 's/.*: ([0-9]+) passed.*/\1/')
  failed=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed.*/\1/')
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  if [ "$code" != "0" ] && [ "$failed" -eq 0 ]; then
    echo "runner exited $code: counted as one failure"
    total_failed=$((total_failed + 1))
  fi
done

known=$(cat "${logs[@]}" | grep -cE "^KNOWN")
echo "test: $known known failures listed"
echo "test: $total_passed passed, $total_failed failed in $((SECONDS - started)) s"
[ "$total_failed" -eq 0 ]
