#!/usr/bin/env bash
# host agent unit testbench, at several bank counts
set -uo pipefail
cd "$(dirname "$0")/../../.."

out=build/agent/host_agent
mkdir -p "$out"

source scripts/build_env.sh
mkdir -p "$out/coverage"
rm -f "$out"/coverage/*.dat
passed=0
failed=0

# with the top level beside it, the one-bank H build hits every line, branch and cover point that
# the six builds hit together, so make test keeps it and make regress adds the others
builds="1:0"
[ "${TOP_LIST:-ci}" = regress ] && builds="$builds 8:1 4:0 8:0 4:1 1:1"
for build in $builds; do
  banks=${build%:*}
  device_mem=${build#*:}
  dir="$out/banks${banks}_dm$device_mem"
  if ! scripts/mem_gate.sh 1 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-MULTIDRIVEN \
      "${coverage[@]}" --top-module tb_host_agent -GBANKS="$banks" -GDEVICE_MEM="$device_mem" \
      -GSEED=$((banks * 7 + device_mem * 3 + 1)) \
      -Idv/unit/host_agent --Mdir "$dir" -o tb \
      rtl/pkg/sea_pkg.sv rtl/if/sea_lreq_if.sv rtl/if/sea_lrsp_if.sv rtl/if/sea_snp_if.sv \
      rtl/if/sea_ldata_if.sv rtl/if/sea_hostmem_if.sv \
      rtl/if/sea_err_if.sv rtl/common/sea_fifo.sv rtl/common/sea_rr_arb.sv \
      rtl/common/sea_credit_counter.sv -f rtl/host.f \
      -f rtl/regs.f rtl/if/sea_bank_ctrl_if.sv rtl/check/sea_host_agent_checker.sv \
      rtl/check/sea_host_agent_formal_checker.sv \
      rtl/check/sea_regs_checker.sv rtl/check/sea_host_binds.sv -f rtl/check/common.f \
      dv/unit/host_agent/tb_host_agent.sv > "$dir.build.txt" 2>&1; then
    echo "FAIL build at BANKS=$banks DEVICE_MEM=$device_mem"
    tail -30 "$dir.build.txt"
    failed=$((failed + 1))
    continue
  fi
  scripts/mem_gate.sh 0 --cores 1 "$dir/tb" +verilator+coverage+file+"$out/coverage/banks${banks}_dm$device_mem.dat" \
    > "$dir.run.txt" 2>&1
  code=$?
  grep -E "^(PASS|FAIL)" "$dir.run.txt" | sed "s/^/banks $banks device_mem $device_mem: /"
  summary=$(grep -E "^host_agent: [0-9]+ passed, [0-9]+ failed" "$dir.run.txt" | tail -1)
  if [ -z "$summary" ] || [ "$code" -ne 0 ]; then
    echo "FAIL run at BANKS=$banks DEVICE_MEM=$device_mem (exit $code)"
    tail -20 "$dir.run.txt"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$summary" | sed -E 's/.*: ([0-9]+) passed.*/\1/')
  f=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed.*/\1/')
  passed=$((passed + p))
  failed=$((failed + f))
done

echo "host_agent: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
