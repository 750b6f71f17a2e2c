#!/usr/bin/env bash
# openroad flow place and route of the 64 KiB two-bank build, checked at the slow and fast corners
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/corners.sh
export TMPDIR=/tmp

fail() {
  echo "pnr: FAILED: $*" >&2
  exit 1
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the openroad flow"
for tool in yosys openroad python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

corner=h_pnr
[ -n "${SEA_CORNERS[$corner]:-}" ] || fail "scripts/corners.sh names no $corner build"
root=$PWD
out=$root/build/pnr
nickname=sea_top_$corner
rm -rf "$out"
mkdir -p "$out"

files=$(scripts/flist.sh rtl/sea_h.f | sed "s|^|$root/|" | tr '\n' ' ')
names=(CAPACITY WAYS BANKS PORTS MSHRS STRIDE_ENGINES WALKERS DEVICE_MEM)
read -r -a values <<< "${SEA_CORNERS[$corner]}"
params=""
for i in "${!names[@]}"; do
  params+="${names[$i]} ${values[$i]} "
done
# a build whose RAMs map onto other macros has its own list
macro_list=syn/macros.txt
if [ -f "syn/macros.$corner.txt" ]; then
  macro_list=syn/macros.$corner.txt
fi
macros=$(sed -n 's/^macro: //p' "$macro_list" | sort | tr '\n' ' ')
[ -n "$macros" ] || fail "$macro_list lists no macro"

flow() {
  nice -n 10 make -C "$out" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$out" SEA_ROOT="$root" SEA_CORNER="$corner" \
    SEA_VERILOG_FILES="$files" SEA_TOP_PARAMS="$params" SEA_MACROS="$macros" NUM_CORES=2 "$@"
}

flow synth > "$out/flow.log" 2>&1 || fail "synthesis, see $out/flow.log"
results=$out/results/asap7/$nickname/base
[ -s "$results/1_2_yosys.v" ] || fail "no netlist"
found=$(grep -oE '^ *fake[a-z0-9_]+ ' "$results/1_2_yosys.v" | tr -d ' ' | sort -u | tr '\n' ' ')
[ "$found" = "$macros" ] || fail "netlist macros '$found' differ from $macro_list '$macros'"

# the flow routes about 30,000 cells an hour, and past 40,000 cells a block is
# placed and routed at reduced size or unit by unit
cells=$(sed -n '/=== design hierarchy ===/,$p' "$out/reports/asap7/$nickname/base/synth_stat.txt" \
  | awk '$NF == "sea_top" { print $1; exit }')
[ -n "$cells" ] || fail "no cell count in synth_stat.txt"
echo "pnr: $cells cells"
[ "$cells" -le 40000 ] || fail "$cells cells, past 40,000: place and route unit by unit"

flow finish >> "$out/flow.log" 2>&1 || fail "place and route, see $out/flow.log"
for file in 6_final.odb 6_final.sdc 6_final.spef; do
  [ -s "$results/$file" ] || fail "no $file"
done

flow run RUN_SCRIPT="$root/syn/pnr/check.tcl" SEA_REPORT="$out/signoff.txt" \
  >> "$out/flow.log" 2>&1 || fail "final checks, see $out/flow.log"

python3 - "$out" "$nickname" <<'EOF' || fail "see $out/signoff.txt"
import glob, json, re, sys
out, nickname = sys.argv[1], sys.argv[2]
report = open(f"{out}/signoff.txt").read()
figures = dict(re.findall(r"^(\w+): (\S+)$", report, re.M))
drc = None
for name in glob.glob(f"{out}/logs/asap7/{nickname}/base/5_*route*.json"):
    drc = json.load(open(name)).get("detailedroute__route__drc_errors", drc)
if drc is None:
    sys.exit("the router reported no DRC count")
expected = ["unrouted_nets"] + [f"{kind}_ws_{corner}" for corner in ("WC", "BC")
                                for kind in ("setup", "hold")]
missing = [name for name in expected if name not in figures]
if missing:
    sys.exit(f"signoff report lacks {missing}")
failures = []
if int(figures["unrouted_nets"]) != 0:
    failures.append(f"{figures['unrouted_nets']} unrouted nets")
if int(drc) != 0:
    failures.append(f"{drc} router DRC violations")
for name in expected[1:]:
    print(f"{name}: {float(figures[name]):.1f} ps")
    if float(figures[name]) < 0:
        failures.append(f"{name} negative")
print(f"router DRC violations: {drc}, unrouted nets: {figures['unrouted_nets']}")
if failures:
    sys.exit(", ".join(failures))
EOF

echo "pnr: passed, reports in $out"
