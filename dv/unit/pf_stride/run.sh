#!/usr/bin/env bash
# stride unit: lint, then the testbench at the smallest, default and largest corners
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
bench=dv/unit/pf_stride
build=build/pf_stride
mkdir -p "$build"

source scripts/build_env.sh
mkdir -p "$build/coverage"
rm -f "$build"/coverage/*.dat

passed=0
failed=0
known=0

tests=(fsm_table density affinity distance random:1 random:2 random:3 random_pem:4 random_pem:5
  drops disable reset counters)
# against the independent model
tests+=(indep_random:1 indep_random:2 indep_crowded:3 indep_crowded:4 indep_backpressure:5
  indep_distance:1 indep_enable:1)

declare -A corners=(
  [small]="-GBANKS=1 -GENGINES=4"
  [default]="-GBANKS=4 -GENGINES=16"
  [large]="-GBANKS=8 -GENGINES=32"
)

mapfile -t common < rtl/common.f
mapfile -t pf < rtl/pf.f
rtl=(rtl/pkg/sea_pkg.sv "${common[@]}" "${pf[@]}")
checkers=(rtl/check/sea_fifo_checker.sv rtl/check/sea_credit_checker.sv
  rtl/check/sea_pf_stride_checker.sv rtl/check/sea_common_binds.sv rtl/check/sea_pf_binds.sv
  rtl/check/sea_pf_stride_cover.sv rtl/check/sea_pf_walk_cover.sv rtl/check/sea_pf_walker_cover.sv
  rtl/check/sea_pf_cover_binds.sv)
bench_files=("$bench/sea_pf_stride_tb_if.sv" "$bench/sea_pf_stride_tb_pkg.sv"
  "$bench/sea_pf_stride_ref_pkg.sv" "$bench/sea_pf_stride_tb.sv")

# a unit linted alone has its interface ports open
waiver=$build/unit_top.vlt
printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/sea_pkg.sv"\n' > "$waiver"
printf 'lint_off -rule UNDRIVEN -file "*rtl/if/*"\nlint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"\n' \
  >> "$waiver"

known_reason() {
  awk -v test="$1" -v corner="$2" \
    '$1 == test && ($2 == corner || $2 == "all") {$1 = ""; $2 = ""; sub(/^ +/, ""); print; exit}' \
    "$bench/known_failures.txt" 2> /dev/null
}

record() {
  local status=$1
  local name=$2
  local corner=$3
  local reason
  reason=$(known_reason "$name" "$corner")
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $corner $name${reason:+ (listed as a known failure: $reason)}"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN $corner $name: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $corner $name"
  fi
}

# verilator -Wall on the unit at each corner, slang on the testbench and unit
for corner in small default large; do
  params=${corners[$corner]/ENGINES/STRIDE_ENGINES}
  # shellcheck disable=SC2086
  if verilator --lint-only -Wall --top-module sea_pf_stride $params "$waiver" \
    rtl/pf/sea_pf_lint.vlt "${rtl[@]}" > "$build/lint_$corner.log" 2>&1; then
    record PASS "lint_verilator" "$corner"
  else
    record FAIL "lint_verilator" "$corner"
    grep -E '^%' "$build/lint_$corner.log" | head -5
  fi
done
if slang --top sea_pf_stride_tb -I"$bench" "${rtl[@]}" "${checkers[@]}" "${bench_files[@]}" \
  > "$build/slang.log" 2>&1 && ! grep -q "warning:" "$build/slang.log"; then
  record PASS lint_slang all
else
  record FAIL lint_slang all
  grep -E 'warning|error' "$build/slang.log" | head -5
fi

# the default build hits all that the three hit together, so the others run in make regress
builds="default"
[ "${TOP_LIST:-ci}" = regress ] && builds="small $builds large"
for corner in $builds; do
  dir=$build/$corner
  # shellcheck disable=SC2086
  if ! scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint -Wno-style \
    "${coverage[@]}" \
    --top-module sea_pf_stride_tb ${corners[$corner]} -I"$bench" --Mdir "$dir" -o tb \
    "${rtl[@]}" "${checkers[@]}" "${bench_files[@]}" > "$build/build_$corner.log" 2>&1; then
    record FAIL build "$corner"
    grep -E '%Error' "$build/build_$corner.log" | head -10
    continue
  fi
  index=0
  for entry in "${tests[@]}"; do
    index=$((index + 1))
    IFS=: read -r test seed <<< "$entry"
    [ -z "$seed" ] && seed=$index
    log=$build/${corner}_${test}_$seed.log
    scripts/mem_gate.sh 0 --cores 1 timeout 600 "$dir/tb" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build/coverage/${corner}_${test}_$seed.dat" > "$log" 2>&1
    status=$?
    if [ $status -eq 0 ] && grep -q "^RESULT $test PASS" "$log"; then
      record PASS "$entry" "$corner"
    else
      record FAIL "$entry" "$corner"
      grep -E '^ERROR|%Error|RESULT' "$log" | head -4 | cut -c1-300 | sed 's/^/    /'
    fi
  done
done

[ $known -gt 0 ] && echo "$known known failures, listed in $bench/known_failures.txt"
echo "pf_stride: $passed passed, $failed failed"
[ $failed -eq 0 ]
