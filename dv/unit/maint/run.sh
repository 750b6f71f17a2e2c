#!/usr/bin/env bash
# maintenance sequencer tests through the registers, with bank stand-ins, at 1, 4 and 8 banks
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/maint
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

# verilator -Wall and slang on the sequencer at each bank count
for banks in 1 2 4 8; do
  if verilator --lint-only -Wall "$waiver" -GBANKS=$banks "${units[@]}" \
    --top-module sea_regs_lint_top > "$build/lint_b$banks.log" 2>&1; then
    pass "lint_verilator_b$banks"
  else
    fail "lint_verilator_b$banks"
    grep -E '%(Warning|Error)' "$build/lint_b$banks.log" | head -5
  fi
  if slang -q --top sea_regs_lint_top -GBANKS=$banks "${units[@]}" > "$build/slang_b$banks.log" \
    2>&1 && ! grep -q "warning:" "$build/slang_b$banks.log"; then
    pass "lint_slang_b$banks"
  else
    fail "lint_slang_b$banks"
    head -5 "$build/slang_b$banks.log"
  fi
done

regs_tb small maint 9 -GCAPACITY=65536 -GWAYS=4 -GBANKS=1 -GDEVICE_MEM=0
regs_tb default maint 9 -GCAPACITY=524288 -GWAYS=8 -GBANKS=4 -GDEVICE_MEM=1
regs_tb large maint 9 -GCAPACITY=2097152 -GWAYS=16 -GBANKS=8 -GDEVICE_MEM=0

echo "maint: $passed passed, $failed failed"
[ $failed -eq 0 ]
