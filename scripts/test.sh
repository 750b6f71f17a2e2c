#!/usr/bin/env bash
# unit and top-level tests, in parallel; each runner ends with "<name>: N passed, M failed"
set -uo pipefail
cd "$(dirname "$0")/.."

out=build/test
mkdir -p "$out"
rm -f "$out"/*.txt

# the largest corners first, so the longest builds start early
runners=()
for corner in h_large d_large h_b8p8m8 d_default h_default h_b8m8 h_m8 d_small h_small; do
  runners+=("dv/run_top.sh $corner")
done
for script in dv/unit/*/run.sh; do
  [ -x "$script" ] && runners+=("$script")
done
runners+=("dv/tb/host/selftest/run.sh")
runners+=("dv/tb/devmem/selftest/run.sh")

# a top-level corner's compilers take up to about 6 GB, so the runners that run together are
# limited by memory; with more at once the machine swaps its page cache and stalls
memory_kb=$(awk '/^MemTotal:/ { print $2 }' /proc/meminfo)
slots=${TEST_SLOTS:-$((memory_kb / 6000000))}
[ "$slots" -ge 1 ] || slots=1
echo "test: ${#runners[@]} runners, $slots at a time"

logs=()
for runner in "${runners[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
  log="$out/$(echo "$runner" | tr ' /' '__').txt"
  logs+=("$log")
  ( $runner > "$log" 2>&1; echo "exit: $?" >> "$log" ) &
done
wait

total_passed=0
total_failed=0
for log in "${logs[@]}"; do
  echo "== $(basename "$log" .txt)"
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

echo "test: $total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
