#!/usr/bin/env bash
# host classes against the behavioural device; ends with "host_selftest: N passed, M failed"
set -uo pipefail
cd "$(dirname "$0")/../../../.."
export SEA_ROOT=$PWD
source scripts/build_env.sh
out=build/vhost
mkdir -p "$out"

scripts/mem_gate.sh 1 verilator --binary --timing -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-WIDTH -Wno-VARHIDDEN \
  -Wno-DECLFILENAME -f dv/tb/host/selftest/sea_host_selftest.f --top-module sea_host_selftest \
  -Mdir "$out/obj_selftest" -o selftest > "$out/selftest_build.log" 2>&1
if [ ! -x "$out/obj_selftest/selftest" ]; then
  tail -20 "$out/selftest_build.log"
  echo "host_selftest: 0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
run() {
  local name=$1 expect=$2
  shift 2
  local log="$out/selftest_$name.log"
  "$out/obj_selftest/selftest" "$@" > "$log" 2>&1
  if grep -q "^$expect" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    grep -m 5 -E "ERROR|FAILED" "$log"
    failed=$((failed + 1))
  fi
}

for mode in fixed race random stress reset dmem; do
  for seed in 1 2; do
    run "${mode}_$seed" "TEST PASSED" +mode=$mode +seed=$seed
  done
done
for fault in exceed_credit slow_answer bad_tag double_request peer_over_device \
  withhold_data_credit bound5; do
  run "fault_$fault" "SELFTEST PASSED" +mode=random +fault=$fault
done
run fault_early_answer "SELFTEST PASSED" +mode=race +fault=early_answer
for fault in dmem_early_ack dmem_serve_device_bias dmem_ack_without_table dmem_reorder \
  dmem_skip_recall; do
  run "fault_$fault" "SELFTEST PASSED" +mode=dmem +fault=$fault
done

echo "host_selftest: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
