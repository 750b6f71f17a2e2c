#!/usr/bin/env bash
# device memory and bias unit testbench at one, four and eight banks, and their lint
set -uo pipefail
cd "$(dirname "$0")/../../.."

out=build/devmem
mkdir -p "$out"

source scripts/build_env.sh
mkdir -p "$out/coverage"
rm -f "$out"/coverage/*.dat
passed=0
failed=0

common=(rtl/pkg/sea_pkg.sv rtl/common/sea_rr_arb.sv rtl/common/sea_ram_macro_pkg.sv
  rtl/common/sea_ram_1p.sv rtl/common/sea_ram_1r1w.sv rtl/if/sea_hostmem_if.sv
  rtl/if/sea_err_if.sv rtl/if/sea_bank_op_if.sv)
mapfile -t units < rtl/devmem.f
checkers=(rtl/check/sea_handshake_checker.sv rtl/check/sea_devmem_checker.sv rtl/check/sea_devmem_read_checker.sv
  rtl/check/sea_devmem_host_checker.sv rtl/check/sea_bias_checker.sv
  rtl/check/sea_bias_flip_checker.sv rtl/check/sea_bias_flip_formal_checker.sv
  rtl/check/sea_devmem_binds.sv)
bench=(dv/unit/devmem/sea_devmem_tb_if.sv dv/unit/devmem/sea_devmem_tb_pkg.sv
  dv/unit/devmem/sea_devmem_tb.sv)

# the units are linted alone, so signals their interface partners drive or read show as
# undriven or unused on the interface side
waiver=$out/interfaces.vlt
printf '`verilator_config\nlint_off -rule UNDRIVEN -file "*rtl/if/*"\nlint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"\nlint_off -rule UNUSEDPARAM -file "*sea_pkg.sv"\n' \
  > "$waiver"

for banks in 1 4 8; do
  for top in sea_devmem sea_bias; do
    log=$out/lint_${top}_$banks.txt
    if verilator --lint-only -Wall --top-module "$top" -GBANKS="$banks" "$waiver" \
        rtl/devmem/sea_devmem_lint.vlt "${common[@]}" "${units[@]}" > "$log" 2>&1; then
      echo "PASS lint verilator $top banks $banks"
      passed=$((passed + 1))
    else
      echo "FAIL lint verilator $top banks $banks"
      grep -E '%(Warning|Error)' "$log" | head -5
      failed=$((failed + 1))
    fi
  done
done

if slang -q --top sea_devmem_tb "${common[@]}" "${units[@]}" "${checkers[@]}" "${bench[@]}" \
    -I dv/unit/devmem > "$out/slang.txt" 2>&1 && ! grep -q "warning:" "$out/slang.txt"; then
  echo "PASS lint slang"
  passed=$((passed + 1))
else
  echo "FAIL lint slang"
  head -20 "$out/slang.txt"
  failed=$((failed + 1))
fi

# yosys reads every unit module with the macros and finds no latch or undriven net
macros=(syn/macros/*.v)
for top in sea_devmem_write sea_devmem_read sea_devmem_host sea_bias_cache sea_bias_flip; do
  if TMPDIR=/tmp yosys -q -l "$out/yosys_$top.txt" -p "read_slang -DSEA_ASAP7_MACROS \
      ${common[*]} rtl/common/sea_ram_1p_macro.sv rtl/common/sea_ram_1r1w_macro.sv \
      ${macros[*]} ${units[*]} --top $top; hierarchy -check -top $top; proc; flatten; \
      opt_clean; check -assert; select -assert-none t:\$dlatch t:\$adlatch" \
      > /dev/null 2>&1; then
    echo "PASS elab yosys $top"
    passed=$((passed + 1))
  else
    echo "FAIL elab yosys $top"
    grep -iE 'error|warning' "$out/yosys_$top.txt" | head -5
    failed=$((failed + 1))
  fi
done

# the four-bank build hits all that the three hit together, so the others run in make regress
builds="4"
[ "${TOP_LIST:-ci}" = regress ] && builds="$builds 1 8"
for banks in $builds; do
  dir="$out/banks$banks"
  if ! scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint \
      -Wno-style --x-assign unique --x-initial unique --timescale 1ns/1ps "${coverage[@]}" \
      --top-module sea_devmem_tb -GBANKS="$banks" \
      -GSEED=$((banks * 11 + 3)) -Idv/unit/devmem --Mdir "$dir" -o tb \
      "${common[@]}" "${units[@]}" "${checkers[@]}" "${bench[@]}" > "$dir.build.txt" 2>&1; then
    echo "FAIL build at BANKS=$banks"
    grep -E '%Error' "$dir.build.txt" | head -20
    failed=$((failed + 1))
    continue
  fi
  # state that reset does not clear starts random
  scripts/mem_gate.sh 0 --cores 1 timeout 600 "$dir/tb" +verilator+rand+reset+2 +verilator+seed+$((banks + 5)) \
    +verilator+coverage+file+"$out/coverage/banks$banks.dat" \
    > "$dir.run.txt" 2>&1
  code=$?
  # more seeds of the random test at the default bank count
  if [ "$banks" -eq 4 ] && [ "$code" -eq 0 ]; then
    for seed in 101 202 303; do
      scripts/mem_gate.sh 0 --cores 1 timeout 600 "$dir/tb" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed \
        +verilator+coverage+file+"$out/coverage/banks${banks}_seed$seed.dat" \
        +test=random > "$dir.seed$seed.txt" 2>&1
      extra=$?
      grep -E "^(TEST|ERROR)" "$dir.seed$seed.txt" | sed "s/^/banks $banks seed $seed: /"
      if [ "$extra" -ne 0 ] || ! grep -q "^devmem: 1 passed, 0 failed" "$dir.seed$seed.txt"; then
        failed=$((failed + 1))
      else
        passed=$((passed + 1))
      fi
    done
  fi
  grep -E "^(TEST|ERROR|figure)" "$dir.run.txt" | sed "s/^/banks $banks: /"
  summary=$(grep -E "^devmem: [0-9]+ passed, [0-9]+ failed" "$dir.run.txt" | tail -1)
  if [ -z "$summary" ] || [ "$code" -ne 0 ]; then
    echo "FAIL run at BANKS=$banks (exit $code)"
    tail -20 "$dir.run.txt"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$summary" | sed -E 's/.*: ([0-9]+) passed.*/\1/')
  f=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed.*/\1/')
  passed=$((passed + p))
  failed=$((failed + f))
done

echo "devmem: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
