#!/usr/bin/env bash
# lint, build and run the common cell testbenches in build/common
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/common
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

mapfile -t cells < rtl/common.f
package=rtl/pkg/sea_pkg.sv
checkers=(rtl/check/sea_fifo_checker.sv rtl/check/sea_credit_checker.sv
  rtl/check/sea_handshake_checker.sv rtl/check/sea_rr_arb_checker.sv)
binds=(rtl/check/sea_common_binds.sv rtl/check/sea_rr_arb_bind.sv)
macros=(syn/macros/*.v)

# sea_pkg is shared by every unit, so its unused constants are waived here
waiver=$build/sea_pkg_waiver.vlt
printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/sea_pkg.sv"\n' > "$waiver"

lint() {
  local name=$1
  shift
  if verilator --lint-only -Wall "$waiver" "$@" > "$build/lint_$name.log" 2>&1; then
    pass "lint_$name"
  else
    fail "lint_$name"
    grep -E '%(Warning|Error)' "$build/lint_$name.log" | head -5
  fi
}

# verilator lint of every cell, behavioural and macro mapped
lint fifo_1 -GDEPTH=1 "$package" "${cells[@]}" --top-module sea_fifo
lint fifo_5 -GDEPTH=5 "$package" "${cells[@]}" --top-module sea_fifo
lint rr_arb_1 -GN=1 "$package" "${cells[@]}" --top-module sea_rr_arb
lint rr_arb_6 -GN=6 "$package" "${cells[@]}" --top-module sea_rr_arb
lint credit_counter "$package" "${cells[@]}" --top-module sea_credit_counter
lint rst_sync "$package" "${cells[@]}" --top-module sea_rst_sync
for width in 8 32 45 57 64; do
  lint "secded_enc_$width" -GDATA_W=$width "$package" "${cells[@]}" --top-module sea_secded_enc
  lint "secded_dec_$width" -GDATA_W=$width "$package" "${cells[@]}" --top-module sea_secded_dec
done
for size in 1x8 300x39 4100x39 24x512 600x16; do
  depth=${size%x*}
  width=${size#*x}
  for ram in ram_1p ram_1r1w ram_1r1w_mask; do
    lint "${ram}_$size" -GDEPTH=$depth -GWIDTH=$width "$package" "${cells[@]}" \
      --top-module "sea_$ram"
    lint "${ram}_${size}_macros" -DSEA_ASAP7_MACROS -GDEPTH=$depth -GWIDTH=$width "$package" \
      "${cells[@]}" "${macros[@]}" --top-module "sea_$ram"
  done
done
for depth in 1 3 4; do
  lint "fifo_checker_$depth" -GDEPTH=$depth "${checkers[@]}" --top-module sea_fifo_checker
done
lint handshake_checker "${checkers[@]}" --top-module sea_handshake_checker
for max in 1 15 16; do
  lint "credit_checker_$max" -GMAX=$max "${checkers[@]}" --top-module sea_credit_checker
done
for n in 1 3 4; do
  lint "rr_arb_checker_$n" -GN=$n "${checkers[@]}" --top-module sea_rr_arb_checker
done

# slang over the cells, checkers and binds
if slang -q "$package" "${cells[@]}" "${checkers[@]}" "${binds[@]}" > "$build/slang.log" 2>&1; then
  pass slang
else
  fail slang
  head -5 "$build/slang.log"
fi
if slang -q -DSEA_ASAP7_MACROS "$package" "${cells[@]}" "${macros[@]}" \
  > "$build/slang_macros.log" 2>&1; then
  pass slang_macros
else
  fail slang_macros
  head -5 "$build/slang_macros.log"
fi

# yosys reads every cell and the macro models, with no latch or undriven net
elaborate() {
  local name=$1
  local top=$2
  shift 2
  if TMPDIR=/tmp yosys -q -l "$build/yosys_$name.log" -p "read_slang $* --top $top; \
    hierarchy -check -top $top; proc; flatten; opt_clean; check -assert; \
    select -assert-none t:\$dlatch t:\$adlatch" > /dev/null 2>&1; then
    pass "yosys_$name"
  else
    fail "yosys_$name"
    grep -iE 'error|warning' "$build/yosys_$name.log" | head -5
  fi
}

for top in sea_fifo sea_rr_arb sea_credit_counter sea_secded_enc sea_secded_dec sea_ram_1p \
  sea_ram_1r1w sea_ram_1r1w_mask sea_rst_sync; do
  elaborate "$top" "$top" "$package" "${cells[@]}"
done
for size in 8192x39 24x512; do
  elaborate "ram_1p_${size}_macros" sea_ram_1p -DSEA_ASAP7_MACROS -G DEPTH=${size%x*} \
    -G WIDTH=${size#*x} "$package" "${cells[@]}" "${macros[@]}"
  elaborate "ram_1r1w_${size}_macros" sea_ram_1r1w -DSEA_ASAP7_MACROS -G DEPTH=${size%x*} \
    -G WIDTH=${size#*x} "$package" "${cells[@]}" "${macros[@]}"
done

# testbenches: name, top module, extra arguments
simulate() {
  local name=$1
  local top=$2
  shift 2
  local dir=$build/$name
  if ! scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-lint -Wno-style \
    "${coverage[@]}" --Mdir "$dir" --top-module "$top" -o "$top" "$@" > "$build/build_$name.log" 2>&1; then
    fail "build_$name"
    grep -E '%Error' "$build/build_$name.log" | head -5
    return
  fi
  scripts/mem_gate.sh 0 --cores 1 "$dir/$top" +verilator+coverage+file+"$build/coverage/$name.dat" > "$build/run_$name.log" 2>&1
  local status=$?
  while read -r _ test result; do
    if [ "$result" = PASS ]; then
      pass "$test"
    else
      fail "$test"
    fi
  done < <(grep -E '^TEST ' "$build/run_$name.log")
  if [ $status -ne 0 ] || ! grep -q '\$finish' "$build/run_$name.log"; then
    fail "run_$name"
    grep -E '%Error|FAIL|expected|missed' "$build/run_$name.log" | head -5
  fi
}

simulate secded sea_secded_tb "$package" "${cells[@]}" dv/unit/common/sea_secded_tb.sv
simulate fifo sea_fifo_tb "$package" "${cells[@]}" "${checkers[@]}" "${binds[@]}" \
  dv/unit/common/sea_fifo_tb.sv
simulate rr_arb sea_rr_arb_tb "$package" "${cells[@]}" "${checkers[@]}" "${binds[@]}" \
  dv/unit/common/sea_rr_arb_tb.sv
simulate credit sea_credit_counter_tb "$package" "${cells[@]}" "${checkers[@]}" "${binds[@]}" \
  dv/unit/common/sea_credit_counter_tb.sv
simulate ram sea_ram_tb "$package" "${cells[@]}" dv/unit/common/sea_ram_tb.sv
simulate ram_macros sea_ram_tb -DSEA_ASAP7_MACROS "$package" "${cells[@]}" "${macros[@]}" \
  dv/unit/common/sea_ram_tb.sv

# every checker rule must fire on a violation of it
if scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-lint -Wno-style \
  --Mdir "$build/checker" --top-module sea_checker_tb -o sea_checker_tb "${checkers[@]}" \
  dv/unit/common/sea_checker_tb.sv > "$build/build_checker.log" 2>&1; then
  if "$build/checker/sea_checker_tb" +scenario=none > "$build/run_checker_none.log" 2>&1; then
    pass checker_quiet
  else
    fail checker_quiet
  fi
  for rule in valid_held payload_held no_push_when_full no_pop_when_empty count_matches \
    head_held head_in_order no_spend_at_zero no_give_at_max load_in_range grant_within_request \
    grant_one_hot grant_valid_is_any_request grant_given grant_index_matches wait_bounded; do
    log=$build/run_checker_$rule.log
    if ! "$build/checker/sea_checker_tb" +scenario=$rule > "$log" 2>&1 &&
      grep -q "Assertion failed in .*\.$rule" "$log"; then
      pass "checker_$rule"
    else
      fail "checker_$rule"
    fi
  done
else
  fail build_checker
fi

echo "common: $passed passed, $failed failed"
[ $failed -eq 0 ]
