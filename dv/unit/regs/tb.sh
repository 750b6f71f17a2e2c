# build and run the register testbench; sourced by the regs and maint runners
# usage: regs_tb <name> <test prefix> <number of tests> <verilator parameters...>

regs_tb_sources=(rtl/pkg/sea_pkg.sv rtl/common/sea_rr_arb.sv rtl/if/sea_bank_ctrl_if.sv
  rtl/if/sea_err_if.sv $(cat rtl/regs.f) rtl/check/sea_regs_checker.sv
  rtl/check/sea_maint_checker.sv rtl/check/sea_regs_binds.sv dv/tb/sea_tb_report_pkg.sv
  dv/tb/sea_apb_tb_if.sv dv/unit/regs/sea_regs_tb_if.sv dv/unit/regs/sea_regs_tb_pkg.sv
  dv/unit/regs/sea_regs_tb.sv)

regs_tb() {
  local name=$1
  local prefix=$2
  local expected=$3
  shift 3
  local dir=$build/$name
  if ! scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint -Wno-style \
    +incdir+dv/tb +incdir+dv/unit/regs +incdir+dv/unit/maint --Mdir "$dir" "${coverage[@]}" \
    --top-module sea_regs_tb -o sea_regs_tb "$@" "${regs_tb_sources[@]}" \
    > "$build/build_$name.log" 2>&1; then
    fail "build_$name"
    grep -E '%Error' "$build/build_$name.log" | head -5
    return
  fi
  scripts/mem_gate.sh 0 --cores 1 timeout 600 "$dir/sea_regs_tb" +TESTS="$prefix" +SEED=1 \
    +verilator+coverage+file+"$build/coverage/$name.dat" > "$build/run_$name.log" 2>&1
  local status=$?
  while read -r _ test result _; do
    if [ "$result" = PASS ]; then
      pass "${name}_$test"
    else
      fail "${name}_$test"
    fi
  done < <(grep -E "^TEST ${prefix}_" "$build/run_$name.log")
  local ran
  ran=$(grep -cE "^TEST ${prefix}_" "$build/run_$name.log")
  if [ "$ran" -ne "$expected" ]; then
    fail "${name}_tests_run"
    echo "$ran of $expected tests reported a result"
  fi
  if [ $status -ne 0 ] ||
    grep -q 'Assertion failed' "$build/run_$name.log"; then
    fail "run_$name"
    grep -E '%Error|ERROR|Assertion' "$build/run_$name.log" | head -5
  fi
}

# unit lint: the interfaces at the top of a unit are open, so their ends are waived here
regs_lint_waiver() {
  printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/sea_pkg.sv"\n' > "$1"
  printf 'lint_off -rule UNDRIVEN -file "*rtl/if/*"\n' >> "$1"
  printf 'lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"\n' >> "$1"
}
