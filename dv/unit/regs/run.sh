#!/usr/bin/env bash
# lint the register block and run its register tests in the H and D builds
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/regs
cd "$root" || exit 1
mkdir -p "$build"

source scripts/build_env.sh
mkdir -p "$build/coverage"
rm -f "$build"/coverage/*.dat

passed=0
failed=0

pass() {
  passed=$((passed + 1))
  echo "PASS $1"
}

fail() {
  failed=$((failed + 1))
  echo "FAIL $1"
}

source dv/unit/regs/tb.sh
waiver=$build/waiver.vlt
regs_lint_waiver "$waiver"
units=(rtl/pkg/sea_pkg.sv rtl/common/sea_rr_arb.sv rtl/if/sea_bank_ctrl_if.sv
  rtl/if/sea_err_if.sv $(cat rtl/regs.f) dv/unit/regs/sea_regs_lint_top.sv)

# verilator -Wall and slang on the register block and sequencer, H and D builds
for build_name in "h 0 4" "d 1 4" "h1 0 1" "d8 1 8"; do
  read -r tag device banks <<< "$build_name"
  params=(-GDEVICE_MEM=$device -GBANKS=$banks)
  if verilator --lint-only -Wall "$waiver" "${params[@]}" "${units[@]}" \
    --top-module sea_regs_lint_top > "$build/lint_$tag.log" 2>&1; then
    pass "lint_verilator_$tag"
  else
    fail "lint_verilator_$tag"
    grep -E '%(Warning|Error)' "$build/lint_$tag.log" | head -5
  fi
  if slang -q --top sea_regs_lint_top "${params[@]}" "${units[@]}" > "$build/slang_$tag.log" 2>&1 &&
    ! grep -q "warning:" "$build/slang_$tag.log"; then
    pass "lint_slang_$tag"
  else
    fail "lint_slang_$tag"
    head -5 "$build/slang_$tag.log"
  fi
done

# the d_default build hits all that the three hit together, so the others run in make regress
regs_tb d_default regs 9 -GCAPACITY=524288 -GWAYS=8 -GBANKS=4 -GDEVICE_MEM=1
if [ "${TOP_LIST:-ci}" = regress ]; then
  regs_tb h_default regs 9 -GCAPACITY=524288 -GWAYS=8 -GBANKS=4 -GDEVICE_MEM=0
  regs_tb h_small regs 9 -GCAPACITY=65536 -GWAYS=4 -GBANKS=1 -GDEVICE_MEM=0
fi

echo "regs: $passed passed, $failed failed"
[ $failed -eq 0 ]
