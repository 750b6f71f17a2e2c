#!/usr/bin/env bash
# openroad flow place and route of the 64 KiB two-bank d build at its reduced sizes, unit by unit,
# checked at the slow and fast corners, then static timing of the whole build's netlist; with unit
# names (top for the whole build) it takes only those, in the order of syn/pnr/units.txt
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/corners.sh
export TMPDIR=/tmp

fail() {
  echo "pnr: FAILED: $*" >&2
  exit 1
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the openroad flow"
for tool in yosys sta openroad python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

corner=d_pnr
[ -n "${SEA_CORNERS[$corner]:-}" ] || fail "scripts/corners.sh names no $corner build"
root=$PWD
platform=$FLOW_HOME/platforms/asap7
cell_limit=40000

# unit table, and its macros against the build's list
declare -A unit_module unit_macros
order=()
while read -r unit module _ macros; do
  [ -z "$unit" ] && continue
  [ "${unit:0:1}" = "#" ] && continue
  [ -n "$macros" ] || fail "syn/pnr/units.txt: $unit needs module, part of and macros"
  order+=("$unit")
  unit_module[$unit]=$module
  unit_macros[$unit]=$macros
done < syn/pnr/units.txt
[ "${#order[@]}" -gt 0 ] || fail "syn/pnr/units.txt lists no unit"
macro_list=syn/macros.$corner.txt
[ -f "$macro_list" ] || fail "no macro list $macro_list"
build_macros=$(sed -n 's/^macro: //p' "$macro_list" | sort | xargs)
table_macros=$(for unit in "${order[@]}"; do tr ',' '\n' <<< "${unit_macros[$unit]}"; done \
  | grep -v '^-$' | sort -u | xargs)
[ "$table_macros" = "$build_macros" ] \
  || fail "syn/pnr/units.txt holds '$table_macros', $macro_list '$build_macros'"

selected=("$@")
if [ "${#selected[@]}" -eq 0 ]; then
  selected=("${order[@]}" top)
fi
for unit in "${selected[@]}"; do
  [ "$unit" = top ] || [ -n "${unit_macros[$unit]:-}" ] || fail "syn/pnr/units.txt has no unit $unit"
done

mkdir -p build/pnr
summary=$root/build/pnr/summary.txt
printf '%-12s %-9s %8s %10s %9s %9s %9s %9s %9s %9s %5s %8s  %s\n' unit result cells \
  "area um2" "wns WC" "tns WC" "whs WC" "wns BC" "tns BC" "whs BC" drc unrouted reason \
  > "$summary"

# one unit through the flow; prints its figures and returns nonzero on any unmet check
run_unit() {
  local unit=$1
  local top=${unit_module[$unit]}_syn
  local file_list=syn/units/$top.f
  local out=$root/build/pnr/$unit
  local nickname=${top}_$corner
  local results=$out/results/asap7/$nickname/base
  local logs=$out/logs/asap7/$nickname/base
  rm -rf "$out"
  mkdir -p "$out"
  : > "$out/figures.txt"

  [ -f "$file_list" ] || { echo "no wrapper file list $file_list"; return 1; }
  local files
  files=$(scripts/flist.sh "$file_list" | sed "s|^|$root/|" | tr '\n' ' ')

  local names=(CAPACITY WAYS BANKS PORTS MSHRS STRIDE_ENGINES WALKERS DEVICE_MEM)
  local values params="" i
  read -r -a values <<< "${SEA_CORNERS[$corner]}"
  for i in "${!names[@]}"; do
    params+="${names[$i]} ${values[$i]} "
  done

  local macros=""
  if [ "${unit_macros[$unit]}" != "-" ]; then
    macros=$(tr ',' '\n' <<< "${unit_macros[$unit]}" | sort | xargs)
  fi
  local macro
  for macro in $macros; do
    [ -f "$platform/lef/$macro.lef" ] || { echo "no LEF for $macro"; return 1; }
  done

  flow() {
    nice -n 10 make -C "$out" -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$out" SEA_ROOT="$root" \
      SEA_CORNER="$corner" SEA_TOP="$top" SEA_VERILOG_FILES="$files" SEA_TOP_PARAMS="$params" \
      SEA_MACROS="$macros" NUM_CORES=2 "$@"
  }

  flow synth > "$out/flow.log" 2>&1 || { echo "synthesis, see $out/flow.log"; return 1; }
  local netlist=$results/1_2_yosys.v
  [ -s "$netlist" ] || { echo "no netlist"; return 1; }
  local found
  found=$(grep -oE '^ *fake[a-z0-9_]+ ' "$netlist" | tr -d ' ' | sort -u | xargs || true)
  [ "$found" = "$macros" ] || { echo "netlist macros '$found', table '$macros'"; return 1; }

  # standard cells and their area, macros apart
  local libs
  libs=$(flow -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  [ -n "$libs" ] || { echo "the flow names no slow-corner Liberty"; return 1; }
  local liberty_args="" lib
  for lib in $libs; do
    liberty_args+="-liberty $lib "
  done
  yosys -q -l "$out/stat.log" -p "read_liberty -lib $libs; read_verilog $netlist;
    hierarchy -top $top; tee -q -o $out/stat.json stat $liberty_args -json -hierarchy -top $top" \
    > /dev/null || { echo "netlist statistics, see $out/stat.log"; return 1; }
  local utilization
  utilization=$(flow -s print-CORE_UTILIZATION | sed -n 's/^CORE_UTILIZATION: //p')
  [ -n "$utilization" ] || { echo "the flow names no CORE_UTILIZATION"; return 1; }
  python3 - "$out/stat.json" "$top" "$utilization" >> "$out/figures.txt" <<'EOF' \
    || { echo "no cell count"; return 1; }
import json, sys
pin_pitch, max_utilization = 0.125, float(sys.argv[3])
text = open(sys.argv[1]).read()
stat = json.loads(text[text.index("{"):])
design, top = stat["design"], stat["modules"]["\\" + sys.argv[2]]
by_type = design["num_cells_by_type"]
macro_count = sum(int(entry["count"]) for name, entry in by_type.items() if name.startswith("fake"))
macro_area = sum(float(entry["area"]) for name, entry in by_type.items() if name.startswith("fake"))
print(f"cells: {int(design['num_cells']['count']) - macro_count}")
print(f"area: {float(design['num_cells']['area']) - macro_area:.1f}")
print(f"pins: {int(top['num_port_bits']['local_count'])}")

# the pin layers take about ten pins a micron of die edge, so a unit whose pins need a longer
# edge than its area gives at the configured utilization is placed at a lower one
side = int(top["num_port_bits"]["local_count"]) * pin_pitch / 4
utilization = min(max_utilization, 100 * float(design["num_cells"]["area"]) / side ** 2)
print(f"utilization: {utilization:.2f}")
EOF
  # the reset check needs only the synthesized netlist, so it runs whatever the layout gives
  local gate
  if gate=$(scripts/gate.sh "$unit" "$netlist" "$top" "$out" 2>&1 | tail -n 1
    exit "${PIPESTATUS[0]}"); then
    echo "gate: passed" >> "$out/figures.txt"
  else
    echo "gate: failed, ${gate#gate: FAILED: }" >> "$out/figures.txt"
  fi

  local cells
  cells=$(sed -n 's/^cells: //p' "$out/figures.txt")
  [ "$cells" -le "$cell_limit" ] \
    || { echo "$cells cells, past $cell_limit: take its modules in syn/pnr/units.txt"; return 1; }

  utilization=$(sed -n 's/^utilization: //p' "$out/figures.txt")
  flow finish CORE_UTILIZATION="$utilization" >> "$out/flow.log" 2>&1 \
    || { echo "place and route, see $out/flow.log"; return 1; }
  local file
  for file in 6_final.odb 6_final.sdc 6_final.spef 6_final.v; do
    [ -s "$results/$file" ] || { echo "no $file"; return 1; }
  done

  flow run RUN_SCRIPT="$root/syn/pnr/check.tcl" SEA_REPORT="$out/signoff.txt" \
    >> "$out/flow.log" 2>&1 || { echo "final checks, see $out/flow.log"; return 1; }

  python3 - "$out" "$logs" <<'EOF'
import json, os, re, sys
out, logs = sys.argv[1], sys.argv[2]
report = open(f"{out}/signoff.txt").read()
figures = dict(re.findall(r"^(\w+): (\S+)$", report, re.M))
route_metrics = f"{logs}/5_2_route.json"
if not os.path.exists(route_metrics):
    sys.exit("no router metrics 5_2_route.json")
drc = json.load(open(route_metrics)).get("detailedroute__route__drc_errors")
if drc is None:
    sys.exit("the router reported no DRC count")
expected = ["unrouted_nets", "endpoints"] + [f"{kind}_{corner}" for corner in ("WC", "BC")
                                for kind in ("setup_ws", "setup_tns", "hold_ws")]
missing = [name for name in expected if name not in figures]
if missing:
    sys.exit(f"signoff report lacks {missing}")
with open(f"{out}/figures.txt", "a") as channel:
    for name in expected:
        channel.write(f"{name}: {figures[name]}\n")
    channel.write(f"drc: {drc}\n")
failures = []
if int(figures["endpoints"]) <= 0:
    failures.append("no timed endpoint")
if int(figures["unrouted_nets"]) != 0:
    failures.append(f"{figures['unrouted_nets']} unrouted nets")
if int(drc) != 0:
    failures.append(f"{drc} router DRC violations")
for corner in ("WC", "BC"):
    for kind in ("setup", "hold"):
        if float(figures[f"{kind}_ws_{corner}"]) < 0:
            failures.append(f"{kind} slack {float(figures[f'{kind}_ws_{corner}']):.1f} ps at {corner}")
if failures:
    sys.exit(", ".join(failures))
EOF
}


# The unit runs time neither the paths between units nor the glue of the bank, the port and the
# device memory path, which is not placed, so the whole build's netlist (make synth-layout) is
# timed at the slow corner as well. It is synthesized again when any of its sources is newer.
# Hold is not checked here, because the netlist has ideal clocks and no hold repair.
run_top() {
  local out=$root/build/pnr/top
  local synth=$root/build/synth/$corner
  local netlist=$synth/results/asap7/sea_top_$corner/base/1_2_yosys.v
  rm -rf "$out"
  mkdir -p "$out"
  : > "$out/figures.txt"

  local sources newer=""
  sources=$(scripts/flist.sh rtl/sea_h.f | sed "s|^|$root/|" | tr '\n' ' ')
  if [ -s "$netlist" ]; then
    # shellcheck disable=SC2086
    newer=$(find $sources "$root/scripts/corners.sh" "$root/syn/config.mk" \
      "$root/syn/constraints.sdc" "$root/$macro_list" -newer "$netlist" -print | head -n 1)
  fi
  if [ ! -s "$netlist" ] || [ -n "$newer" ]; then
    scripts/synth.sh "$corner" > "$out/synth.log" 2>&1 \
      || { echo "synthesis of the whole build, see $out/synth.log"; return 1; }
  fi
  [ -s "$netlist" ] || { echo "no netlist of the whole build at $netlist"; return 1; }
  echo "netlist: $netlist" >> "$out/figures.txt"

  local libs
  libs=$(make -s -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$out" SEA_ROOT="$root" SEA_CORNER="$corner" SEA_TOP=sea_top \
    SEA_MACROS="$(sed -n 's/^macro: //p' "$macro_list" | xargs)" print-WC_LIB_FILES \
    | sed -n 's/^WC_LIB_FILES: //p')
  [ -n "$libs" ] || { echo "the flow names no slow-corner Liberty"; return 1; }
  SEA_TOP=sea_top SEA_NETLIST="$netlist" SEA_LIBS="$libs" SEA_SDC="$root/syn/constraints.sdc" \
    SEA_REPORT="$out/timing.txt" SEA_PATHS="$out/paths.json" SEA_UNITS="$out/unit_paths.json" \
    sta -no_init -exit syn/timing.tcl > "$out/sta.log" 2>&1 \
    || { echo "static timing, see $out/sta.log"; return 1; }

  python3 - "$out" <<'EOF'
import re, sys
out = sys.argv[1]
report = open(f"{out}/timing.txt").read()
for section in ("== check_setup", "== setup paths", "== figures"):
    if section not in report:
        sys.exit(f"timing report has no '{section}' section")
setup_check = report.split("== check_setup ==", 1)[1].split("==", 1)[0]
if setup_check.strip():
    sys.exit(f"check_setup reported: {setup_check.strip()[:400]}")
figures = {}
for key in ("wns", "tns", "failing_endpoints", "endpoints"):
    match = re.search(rf"^{key}: (-?[0-9.]+(?:e[-+]?[0-9]+)?)$", report, re.M)
    if not match:
        sys.exit(f"timing report has no {key} figure")
    figures[key] = float(match.group(1))
with open(f"{out}/figures.txt", "a") as channel:
    channel.write(f"endpoints: {int(figures['endpoints'])}\n")
    channel.write(f"setup_ws_WC: {figures['wns']}\n")
    channel.write(f"setup_tns_WC: {figures['tns']}\n")
if figures["endpoints"] <= 0:
    sys.exit("no timed endpoint")
if figures["wns"] < 0:
    sys.exit(f"setup slack {figures['wns']:.1f} ps at WC, {int(figures['failing_endpoints'])} "
             f"of {int(figures['endpoints'])} endpoints failing")
EOF
}

# one figure of a unit, slacks in ps to one decimal, or - where the run stopped before it
figure() {
  local value
  value=$(sed -n "s/^$2: //p" "build/pnr/$1/figures.txt" 2> /dev/null)
  if [ -z "$value" ]; then
    echo "-"
  elif [[ "$2" == *_ws_* || "$2" == *_tns_* ]]; then
    printf '%.1f' "$value"
  else
    echo "$value"
  fi
}

failed=()
for unit in "${order[@]}" top; do
  [[ " ${selected[*]} " == *" $unit "* ]] || continue
  echo "pnr: $unit"
  result=passed
  reason=""
  step=run_unit
  [ "$unit" = top ] && step=run_top
  if ! reason=$("$step" "$unit" 2>&1 | tail -n 1; exit "${PIPESTATUS[0]}"); then
    result=failed
  fi

  gate=$(sed -n 's/^gate: //p' "build/pnr/$unit/figures.txt" 2> /dev/null)
  if [ -n "$gate" ]; then
    reason+="${reason:+, }reset check $gate"
    [ "$gate" = passed ] || result=failed
  fi
  if [ "$result" = failed ]; then
    failed+=("$unit")
  fi
  printf '%-12s %-9s %8s %10s %9s %9s %9s %9s %9s %9s %5s %8s  %s\n' "$unit" "$result" \
    "$(figure "$unit" cells)" "$(figure "$unit" area)" "$(figure "$unit" setup_ws_WC)" \
    "$(figure "$unit" setup_tns_WC)" "$(figure "$unit" hold_ws_WC)" \
    "$(figure "$unit" setup_ws_BC)" "$(figure "$unit" setup_tns_BC)" \
    "$(figure "$unit" hold_ws_BC)" "$(figure "$unit" drc)" "$(figure "$unit" unrouted_nets)" \
    "$reason" >> "$summary"
  echo "pnr: $unit $result${reason:+: $reason}"
done

cat "$summary"
[ "${#failed[@]}" -eq 0 ] || fail "${failed[*]}"
echo "pnr: passed, reports in build/pnr"
