#!/usr/bin/env bash
# port unit testbench: two ports and the crossbar against bank models, with the bound checkers
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
bench=dv/unit/port
build=build/vport
mkdir -p "$build"

source scripts/build_env.sh
mkdir -p "$build/coverage"
rm -f "$build"/coverage/*.dat

passed=0
failed=0
known=0

tests=(dir_bursts dir_narrow dir_merge dir_id_order dir_atomics dir_hints dir_errors
  dir_read_pass dir_long_burst dir_device_cap dir_closed dir_reset dir_wrap_write dir_wrap_read
  dir_wrap_slots dir_wrap_map
  perf_store_rate rnd_mix:1 rnd_mix:2 rnd_mix:3 rnd_mix:4 rnd_mix:5)

sources=(rtl/pkg/sea_pkg.sv rtl/if/sea_req_if.sv rtl/if/sea_rsp_if.sv rtl/pf/sea_pf_pkg.sv
  rtl/if/sea_pf_hint_if.sv)
mapfile -t common < rtl/common.f
mapfile -t port < rtl/port.f
mapfile -t xbar < rtl/xbar.f
sources+=("${common[@]}" "${port[@]}" "${xbar[@]}")
sources+=(rtl/check/sea_handshake_checker.sv rtl/check/sea_fifo_checker.sv
  rtl/check/sea_credit_checker.sv rtl/check/sea_port_checker.sv rtl/check/sea_port_answer_checker.sv
  rtl/check/sea_xbar_checker.sv rtl/check/sea_port_rrob_formal_checker.sv
  rtl/check/sea_port_wrob_formal_checker.sv
  rtl/check/sea_common_binds.sv rtl/check/sea_port_binds.sv)
sources+=("$bench/sea_port_tb_if.sv" "$bench/sea_port_tb_pkg.sv" "$bench/sea_port_tb.sv")

# known failures: test entry as listed above, reason
known_reason() {
  awk -v test="$1" '$1 == test {$1 = ""; sub(/^ +/, ""); print; exit}' \
    "$bench/known_failures.txt" 2> /dev/null
}

record() {
  local status=$1
  local test=$2
  local reason
  reason=$(known_reason "$test")
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS $test (listed as a known failure: $reason)"
    else
      echo "PASS $test"
    fi
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN $test: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $test"
  fi
}

if ! scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint -Wno-style \
  "${coverage[@]}" --Mdir "$build/obj" --top-module sea_port_tb -o sea_port_tb "${sources[@]}" \
  > "$build/build.log" 2>&1; then
  grep -E '%Error' "$build/build.log" | head -10
  echo "FAIL build"
  echo "port: 0 passed, 1 failed"
  exit 1
fi

for entry in "${tests[@]}"; do
  test=${entry%%:*}
  seed=1
  [ "$entry" != "$test" ] && seed=${entry#*:}
  log=$build/$(echo "$entry" | tr ':' '_').log
  if scripts/mem_gate.sh 0 --cores 1 timeout 600 "$build/obj/sea_port_tb" +test="$test" +seed="$seed" \
    +verilator+coverage+file+"$build/coverage/${test}_$seed.dat" > "$log" 2>&1 &&
    grep -q "^TEST $test PASS" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
    record PASS "$entry"
  else
    record FAIL "$entry"
    grep -E "ERROR|%Error|Assertion failed" "$log" | head -5
  fi
done

echo "port: $passed passed, $failed failed, $known known"
[ "$failed" -eq 0 ]
