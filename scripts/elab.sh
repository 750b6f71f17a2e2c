#!/usr/bin/env bash
# yosys reads the whole design: no latch, loop, undriven or multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/corners.sh
export TMPDIR=/tmp

out=build/elab
mkdir -p "$out"
corners=(h_small h_default d_small d_default)
failed=0
passed=0

for corner in "${corners[@]}"; do
  params=$(sea_corner_params "$corner")
  log="$out/yosys_$corner.txt"
  script="read_slang --top sea_top $params -f rtl/sea_h.f; hierarchy -check -top sea_top; proc;"
  script+=" opt_clean; check -assert; select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
  # yosys takes up to 1.4 GB at a default corner
  memory=2
  [ "${corner#*_}" = small ] && memory=1
  if scripts/mem_gate.sh "$memory" yosys -q -l "$log" -p "$script" > /dev/null 2>&1; then
    echo "elab $corner: clean"
    passed=$((passed + 1))
  else
    echo "elab $corner: FAILED"
    grep -iE "error|warning|latch|loop|driver|undriven" "$log" | head -40
    failed=$((failed + 1))
  fi
done

echo "elab: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
