#!/usr/bin/env bash
# openroad flow synthesis of one build corner, then static timing at the slow corner
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/corners.sh
export TMPDIR=/tmp

fail() {
  echo "synth: FAILED: $*" >&2
  exit 1
}

# a unit is synthesized alone through its wrapper in syn/units, at the parameters of a build
unit=""
if [ "${1:-}" = --unit ]; then
  unit=${2:-}
  shift 2 || fail "--unit needs a unit name"
fi
corner=${1:-h_default}
shift || true
top=sea_top
file_list=rtl/sea_h.f
name=$corner
if [ -n "$unit" ]; then
  top=sea_${unit}_syn
  file_list=syn/units/$top.f
  name=${unit}_$corner
  [ -f "$file_list" ] || fail "no file list $file_list for unit $unit"
fi
overrides=("$@")
[ -n "${SEA_CORNERS[$corner]:-}" ] || fail "unknown corner $corner"
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the openroad flow"
for tool in yosys sta openroad python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

root=$PWD
out=$root/build/synth/$name
if [ "${#overrides[@]}" -gt 0 ]; then
  out+=_custom
fi
platform=$FLOW_HOME/platforms/asap7
nickname=${top}_$corner
rm -rf "$out"
mkdir -p "$out"

files=$(scripts/flist.sh "$file_list" | sed "s|^|$root/|" | tr '\n' ' ')
names=(CAPACITY WAYS BANKS PORTS MSHRS STRIDE_ENGINES WALKERS DEVICE_MEM)
read -r -a values <<< "${SEA_CORNERS[$corner]}"
params=""
for i in "${!names[@]}"; do
  params+="${names[$i]} ${values[$i]} "
done

# macro list, checked against the macros the wrappers choose for this corner
# a build whose RAMs map onto other macros has its own list
macro_list=syn/macros.txt
if [ -f "syn/macros.$corner.txt" ]; then
  macro_list=syn/macros.$corner.txt
fi
macros=$(sed -n 's/^macro: //p' "$macro_list" | sort | xargs)
[ -n "$macros" ] || fail "$macro_list lists no macro"
all_macro_libs=$(ls "$platform"/lib/NLDM/fake*.lib | tr '\n' ' ')
blackboxes=""
for lib in $all_macro_libs; do
  blackboxes+="--blackboxed-module $(basename "$lib" .lib) "
done
elab="read_liberty -lib $all_macro_libs;"
elab+=" read_slang -D SYNTHESIS -D SEA_ASAP7_MACROS --compat=vcs --ignore-assertions"
elab+=" --top $top $(sea_corner_params "$corner") $blackboxes $files;"
elab+=" hierarchy -top $top; tee -q -o $out/elab_stat.json stat -json -hierarchy -top $top"
yosys -q -l "$out/elab.log" -p "$elab" > /dev/null || fail "elaboration, see $out/elab.log"
chosen=$(python3 - "$out/elab_stat.json" <<'EOF'
import json, sys
cells = json.load(open(sys.argv[1]))["design"]["num_cells_by_type"]
print(" ".join(sorted(name for name in cells if name.startswith("fake"))))
EOF
)
# a unit synthesized alone takes the macros its own wrappers choose, a subset of the build's list
if [ -n "$unit" ]; then
  for macro in $chosen; do
    [[ " $macros " == *" $macro "* ]] || fail "$unit instantiates $macro, not in $macro_list"
  done
  macros=$chosen
elif [ "$chosen" != "$macros" ]; then
  fail "$macro_list lists '$macros' but $corner instantiates '$chosen'"
fi
for macro in $macros; do
  [ -f "$platform/lef/$macro.lef" ] || fail "no LEF for $macro"
  [ -f "$platform/lib/NLDM/$macro.lib" ] || fail "no Liberty for $macro"
done

# openroad flow synthesis
flow() {
  nice -n 5 make -C "$out" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" SEA_ROOT="$root" SEA_CORNER="$corner" \
    SEA_TOP="$top" SEA_VERILOG_FILES="$files" SEA_TOP_PARAMS="$params" SEA_MACROS="$macros" \
    NUM_CORES=2 "${overrides[@]}" "$@"
}
flow synth > "$out/flow.log" 2>&1 || fail "openroad flow synthesis, see $out/flow.log"

netlist=$out/results/asap7/$nickname/base/1_2_yosys.v
[ -s "$netlist" ] || fail "no netlist at $netlist"

# cells and area per unit from the netlist
libs=$(flow -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || fail "the flow names no slow-corner Liberty"
liberty_args=""
for lib in $libs; do
  liberty_args+="-liberty $lib "
done
yosys -q -l "$out/stat.log" -p "read_liberty -lib $libs; read_verilog $netlist;
  hierarchy -top $top; tee -q -o $out/stat.json stat $liberty_args -json -hierarchy -top $top" \
  > /dev/null || fail "netlist statistics, see $out/stat.log"

# static timing at the slow corner
SEA_TOP="$top" SEA_NETLIST="$netlist" SEA_LIBS="$libs" SEA_SDC="$root/syn/constraints.sdc" \
  SEA_REPORT="$out/timing.txt" SEA_PATHS="$out/paths.json" SEA_UNITS="$out/unit_paths.json" \
  sta -no_init -exit syn/timing.tcl > "$out/sta.log" 2>&1 || fail "static timing, see $out/sta.log"

python3 - "$out" "$macros" "${overrides[*]}" "$top" <<'EOF' || fail "reports incomplete or unparsed"
import json, re, sys
out, macros, overrides, top = sys.argv[1], sys.argv[2].split(), sys.argv[3], sys.argv[4]


def load(name):
    text = open(f"{out}/{name}").read()
    return json.loads(text[text.index("{"):])


def unit_of(path):
    parts = path.split(".")
    instance = ".".join(parts[:2] if parts[0].startswith("g_") else parts[:1])
    return instance, "sea_" + instance.split(".")[-1].removeprefix("u_")


# cells and area, macros counted apart
stat = load("stat.json")
design, modules = stat["design"], stat["modules"]
netlist_macros = {name: int(entry["count"]) for name, entry in design["num_cells_by_type"].items()
                  if name.startswith("fake")}
if sorted(netlist_macros) != sorted(macros):
    sys.exit(f"netlist macros {sorted(netlist_macros)} differ from the macro list {macros}")


def totals(entry):
    by_type = entry["num_cells_by_type"]
    macro_count = sum(int(by_type.get(name, {}).get("count", 0)) for name in netlist_macros)
    macro_area = sum(float(by_type.get(name, {}).get("area", 0)) for name in netlist_macros)
    return [int(entry["num_cells"]["count"]) - macro_count,
            float(entry["num_cells"]["area"]) - macro_area, macro_count, macro_area]


units = {}
for module, count in modules["\\" + top].get("num_submodules_by_type", {}).items():
    instance, unit = unit_of(module.split(f"${top}.", 1)[1])
    entry = units.setdefault(unit, [set(), 0, 0.0, 0, 0.0])
    entry[0].add(instance)
    for index, value in enumerate(totals(modules["\\" + module.lstrip("\\")])):
        entry[index + 1] += value * int(count["count"])
all_totals = totals(design)
top_level = [all_totals[0] - sum(entry[1] for entry in units.values()),
             all_totals[1] - sum(entry[2] for entry in units.values())]

# timing figures and paths
report = open(f"{out}/timing.txt").read()
for section in ("== check_setup", "== setup paths", "== hold paths", "== unit endpoints"):
    if section not in report:
        sys.exit(f"timing report has no '{section}' section")
setup_check = report.split("== check_setup ==", 1)[1].split("==", 1)[0]
if setup_check.strip():
    sys.exit(f"check_setup reported: {setup_check.strip()[:400]}")
figures = {}
for key in ("wns", "tns", "whs", "failing_endpoints", "endpoints"):
    match = re.search(rf"^{key}: (-?[0-9.]+(?:e[-+]?[0-9]+)?)$", report, re.M)
    if not match:
        sys.exit(f"timing report has no {key} figure")
    figures[key] = float(match.group(1))
if figures["endpoints"] <= 0:
    sys.exit("no timing endpoint was found")
paths = load("paths.json")["checks"]
groups = load("unit_paths.json")["units"]
if not paths or not groups:
    sys.exit("no setup path reported")


def describe(path):
    points = path["source_path"]
    start, end = points[0]["instance"], points[-1]["instance"]
    levels = len({point["instance"] for point in points} - {start, end})
    delay = (points[-1]["arrival"] - points[0]["arrival"]) * 1e12
    return (f"{path['slack'] * 1e12:9.1f} {levels:6d} {delay:8.1f}  "
            f"{path['startpoint']} -> {path['endpoint']}")


def register(path):
    return re.sub(r"_[0-9]+_", "_", re.sub(r"\[[0-9]+\]", "[]", path["endpoint"]))


timing = {}
for group in groups:
    unit = "top level" if group["unit"] == "top" else unit_of(group["unit"])[1]
    entry = timing.setdefault(unit, [0, 0, [], set()])
    entry[0] += group["endpoints"]
    entry[1] += group["failing"]
    entry[2].extend(group["report"]["checks"])
for entry in timing.values():
    ranked, entry[2] = sorted(entry[2], key=lambda path: path["slack"]), []
    for path in ranked:
        if register(path) not in entry[3]:
            entry[3].add(register(path))
            entry[2].append(path)
worst = sorted((path for entry in timing.values() for path in entry[2]),
               key=lambda path: path["slack"])

summary = open(f"{out}/summary.txt", "w")


def emit(line=""):
    print(line)
    summary.write(line + "\n")


if overrides:
    emit(f"flow overrides: {overrides}")
emit(f"{'unit':<16} {'instances':>9} {'cells':>9} {'area um2':>11} {'macros':>7} {'macro um2':>10}")
for unit, entry in sorted(units.items()):
    emit(f"{unit:<16} {len(entry[0]):>9} {entry[1]:>9} {entry[2]:>11.1f} {entry[3]:>7} "
         f"{entry[4]:>10.1f}")
emit(f"{'top level':<16} {'':>9} {top_level[0]:>9} {top_level[1]:>11.1f}")
emit(f"{'total':<16} {'':>9} {all_totals[0]:>9} {all_totals[1]:>11.1f} {all_totals[2]:>7} "
     f"{all_totals[3]:>10.1f}")
emit()
for name, count in sorted(netlist_macros.items()):
    emit(f"macro {name}: {count}")
emit()
emit(f"wns {figures['wns']:.1f} ps, tns {figures['tns']:.1f} ps, "
     f"{int(figures['failing_endpoints'])} of {int(figures['endpoints'])} endpoints failing, "
     f"worst hold slack {figures['whs']:.1f} ps")
emit()
emit("10 worst registers")
emit(f"{'slack ps':>9} {'levels':>6} {'delay ps':>8}  startpoint -> endpoint")
for path in worst[:10]:
    emit(describe(path))
for unit, entry in sorted(timing.items()):
    emit()
    emit(f"{unit}: {entry[0]} endpoints, {entry[1]} failing")
    for path in sorted(entry[2], key=lambda path: path["slack"])[:5]:
        emit(describe(path))
EOF

echo "synth: $name done, reports in $out"
