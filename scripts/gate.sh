#!/usr/bin/env bash
# reset check of a synthesized netlist in icarus with the asap7 cell models: from X, every input
# low and reset held eight cycles, the control outputs that syn/pnr/control_outputs.txt lists for
# the unit must be known in the last reset cycle and the 32 cycles after it
# usage: scripts/gate.sh <unit or top> <netlist> <module> <report folder>
# for the whole build (top) the netlist then runs the store, load and miss test of dv/gate
set -euo pipefail
cd "$(dirname "$0")/.."

fail() {
  echo "gate: FAILED: $*" >&2
  exit 1
}

[ "$#" -eq 4 ] || fail "usage: scripts/gate.sh <unit or top> <netlist> <module> <report folder>"
unit=$1
netlist=$2
top=$3
out=$4
for tool in python3 iverilog vvp; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
[ -f "$cells/empty.v" ] || fail "no asap7 cell models in $cells"
[ -s "$netlist" ] || fail "no netlist $netlist"
mkdir -p "$out"

python3 - "$netlist" "$top" "$unit" syn/pnr/control_outputs.txt > "$out/gate_tb.v" <<'EOF' \
  || fail "no testbench for $top"
import re, sys
netlist, top, unit, list_file = sys.argv[1:]
control = [line.split()[1] for line in open(list_file)
           if line.strip() and not line.startswith("#") and line.split()[0] == unit]
if not control:
    sys.exit(f"{list_file} lists no control output for {unit}")
text = open(netlist).read()
match = re.search(rf"^module {top}\s*\(.*?\);(.*?)^endmodule", text, re.M | re.S)
if not match:
    sys.exit(f"no module {top}")
ports = re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\w+)\s*;", match.group(1), re.M)
outputs = [(width, name) for kind, width, name in ports if kind == "output"]
inputs = [(width, name) for kind, width, name in ports if kind == "input"]
if "clk" not in {name for _, name in inputs}:
    sys.exit("port list lacks clk")
missing = sorted(set(control) - {name for _, name in outputs})
if missing:
    sys.exit(f"listed control outputs that {top} lacks: {missing}")
lines = ["`timescale 1ns/1ps", "module gate_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;",
         "  integer cycle;", "  integer unknown = 0;", "  integer unknown_data = 0;"]
lines += [f"  reg {width} {name} = 0;" for width, name in inputs if name not in ("clk", "rst_n")]
lines += [f"  wire {width} {name};" for width, name in outputs]
lines += [f"  {top} dut ("]
lines += [",\n".join(f"    .{name}({name})" for _, name in inputs + outputs), "  );"]
lines += ["  always #0.938 clk = ~clk;", "  initial begin", "    repeat (8) @(posedge clk);",
          "    for (cycle = 0; cycle <= 32; cycle = cycle + 1) begin", "      @(negedge clk);"]
for _, name in outputs:
    kind, counter = ("control", "unknown") if name in control else ("data", "unknown_data")
    lines += [f"      if (^{name} === 1'bx) begin",
              f"        $display(\"gate: cycle %0d {kind} output {name} = %b\", cycle, {name});",
              f"        {counter} = {counter} + 1;", "      end"]
lines += ["      if (cycle == 0) rst_n = 1'b1;", "    end",
          "    $display(\"gate: %0d unknown data output samples\", unknown_data);",
          f"    if (unknown == 0) $display(\"gate: control outputs known, {len(control)} ports\");",
          "    else $display(\"gate: %0d unknown control output samples\", unknown);", "    $finish;",
          "  end", "endmodule"]
print("\n".join(lines))
EOF

mapfile -t models < syn/macros.f
iverilog -g2005 -o "$out/gate.vvp" -s gate_tb "$out/gate_tb.v" "$netlist" "$cells"/*RVT*.v \
  "$cells/empty.v" "${models[@]}" > "$out/gate.log" 2>&1 || fail "icarus compile, see $out/gate.log"
timeout 3600 vvp -n "$out/gate.vvp" >> "$out/gate.log" 2>&1 || fail "icarus run, see $out/gate.log"
grep -q '^gate: control outputs known' "$out/gate.log" || fail "see $out/gate.log"
echo "gate: $unit passed, $(grep -c '^gate: cycle .* data output' "$out/gate.log" || true) unknown data samples"

# whole build: one top-level test on the netlist
if [ "$unit" = top ]; then
  iverilog -g2012 -o "$out/test.vvp" -s sea_gate_tb dv/gate/sea_gate_tb.sv "$netlist" \
    "$cells"/*RVT*.v "$cells/empty.v" "${models[@]}" > "$out/test.log" 2>&1 \
    || fail "icarus compile of the top-level test, see $out/test.log"
  timeout 7200 vvp -n "$out/test.vvp" >> "$out/test.log" 2>&1 \
    || fail "icarus run of the top-level test, see $out/test.log"
  grep -q '^gate test: passed' "$out/test.log" || fail "top-level test, see $out/test.log"
  echo "gate: top-level test passed"
fi
