#!/usr/bin/env bash
# verilator -Wall and slang on every shipped build corner
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/corners.sh

out=build/lint
mkdir -p "$out"
corners=(h_small h_default h_large d_small d_default d_large)
failed=0
passed=0

for corner in "${corners[@]}"; do
  params=$(sea_corner_params "$corner")

  if scripts/mem_gate.sh 1 verilator --lint-only -Wall --top-module sea_top $params rtl/sea_lint.vlt rtl/pf/sea_pf_lint.vlt rtl/devmem/sea_devmem_lint.vlt \
      -f rtl/sea_h.f -f rtl/sea_check.f > "$out/verilator_$corner.txt" 2>&1; then
    echo "lint verilator $corner: clean"
    passed=$((passed + 1))
  else
    echo "lint verilator $corner: FAILED"
    sed -n 1,40p "$out/verilator_$corner.txt"
    failed=$((failed + 1))
  fi

  if scripts/mem_gate.sh 1 slang --top sea_top $params -f rtl/sea_h.f -f rtl/sea_check.f \
      > "$out/slang_$corner.txt" 2>&1 && ! grep -q "warning:" "$out/slang_$corner.txt"; then
    echo "lint slang $corner: clean"
    passed=$((passed + 1))
  else
    echo "lint slang $corner: FAILED"
    sed -n 1,40p "$out/slang_$corner.txt"
    failed=$((failed + 1))
  fi
done

echo "lint: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
