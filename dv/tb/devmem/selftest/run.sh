#!/usr/bin/env bash
# device memory model against a behavioural master; ends with "devmem_selftest: N passed, M failed"
set -uo pipefail
cd "$(dirname "$0")/../../../.."
export SEA_ROOT=$PWD
source scripts/build_env.sh
out=build/vdevmem
mkdir -p "$out"

scripts/mem_gate.sh 1 verilator --binary --timing -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-WIDTH -Wno-VARHIDDEN \
  -Wno-DECLFILENAME -f dv/tb/devmem/selftest/sea_devmem_selftest.f \
  --top-module sea_devmem_selftest -Mdir "$out/obj" -o selftest > "$out/build.log" 2>&1
if [ ! -x "$out/obj/selftest" ]; then
  tail -20 "$out/build.log"
  echo "devmem_selftest: 0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
run() {
  local name=$1 expect=$2
  shift 2
  local log="$out/$name.log"
  "$out/obj/selftest" "$@" > "$log" 2>&1
  if grep -q "^$expect" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    grep -m 5 -E "ERROR|FAILED" "$log"
    failed=$((failed + 1))
  fi
}

for mode in fixed random errors reset; do
  for seed in 1 2; do
    run "${mode}_$seed" "TEST PASSED" +mode=$mode +seed=$seed
  done
done
for fault in reorder bad_size unaligned no_wlast unstable unexplained_partial same_id_reorder \
  short_latency; do
  run "fault_$fault" "SELFTEST PASSED" +mode=random +fault=$fault
done

echo "devmem_selftest: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
