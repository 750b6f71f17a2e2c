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
for corner in d_small h_small h_b8p8m8 h_b8m8 h_m8; do
  runners+=("dv/run_top.sh $corner")
done
for script in dv/unit/*/run.sh; do
  [ "$script" = dv/unit/bank/run.sh ] && continue
  [ -x "$script" ] && runners+=("$script")
done
runners+=("dv/tb/host/selftest/run.sh")
runners+=("dv/tb/devmem/selftest/run.sh")

# two runners a core pair, each compiling and running two at a time; the compiles that run
# together are held to the memory by scripts/mem_gate.sh
cores=$(nproc)
slots=${TEST_SLOTS:-$((cores / 2))}
[ "$slots" -ge 1 ] || slots=1
share=$((cores / slots))
[ "$share" -ge 2 ] || share=2
export SEA_BUILD_JOBS=${SEA_BUILD_JOBS:-$share}
export TOP_JOBS=${TOP_JOBS:-$share}
# the largest corners run their long tests on twice the share, because they finish last
large_jobs=$((TOP_JOBS * 2))
[ "$large_jobs" -le "$cores" ] || large_jobs=$cores
echo "test: ${#runners[@]} runners of the $list list, $slots at a time, $SEA_BUILD_JOBS compile jobs and $TOP_JOBS runs each"

started=$SECONDS
logs=()
for runner in "${runners[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
  log="$out/$(echo "$runner" | tr ' /' '__').txt"
  logs+=("$log")
  (
    begun=$SECONDS
    case "$runner" in
      *_large) TOP_JOBS=$large_jobs $runner > "$log" 2>&1 ;;
      *) $runner > "$log" 2>&1 ;;
    esac
    code=$?
    echo "time: $((SECONDS - begun)) s" >> "$log"
    echo "exit: $code" >> "$log"
  ) &
done
wait

total_passed=0
total_failed=0
for log in "${logs[@]}"; do
  echo "== $(basename "$log" .txt) ($(sed -n 's/^time: //p' "$log" | tail -1))"
  grep -E "PASS|FAIL|KNOWN|figure:|passed, [0-9]+ failed" "$log" | tail -60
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
