#!/usr/bin/env bash
# merge the coverage data that make test left, and report rtl/ lines and branches per unit and every
# cover point; fails without data, on an unreadable file, below 90% in any unit or on a missed point
# that dv/coverage/known_misses.txt does not list
set -uo pipefail
cd "$(dirname "$0")/.."

out=build/coverage
mkdir -p "$out"
rm -f "$out"/merged.dat "$out"/report.txt

# one data folder per runner of make test
folders=(build/vbank/coverage build/common/coverage build/devmem/coverage
  build/agent/host_agent/coverage build/maint/coverage build/pf_stride/coverage
  build/pf_walker/coverage build/vport/coverage build/regs/coverage)
# the builds of the other corners carry no counters (dv/run_top.sh)
for corner in h_small d_small; do
  folders+=("build/dv_top/$corner/coverage")
done

files=()
missing=0
for folder in "${folders[@]}"; do
  mapfile -t found < <(find "$folder" -name '*.dat' 2> /dev/null | sort)
  echo "data: $folder, ${#found[@]} files"
  if [ "${#found[@]}" -eq 0 ]; then
    echo "FAIL no coverage data in $folder (run make test first)"
    missing=$((missing + 1))
  fi
  files+=("${found[@]}")

  # a run that stops on an error or a time-out writes no data
  for log in "$(dirname "$folder")"/*.*.log; do
    [ -f "$log" ] || continue
    run=$(basename "$log" .log)
    [ -f "$folder/$run.dat" ] || echo "no data: $run at $(basename "$(dirname "$folder")")"
  done
done
if [ "$missing" -gt 0 ] || [ "${#files[@]}" -eq 0 ]; then
  echo "coverage: FAILED, $missing data folders empty"
  exit 1
fi

if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" > "$out/merge.log" 2>&1; then
  head -5 "$out/merge.log"
  echo "coverage: FAILED, a data file cannot be read"
  exit 1
fi
# annotated sources for finding the gaps
rm -rf "$out/annotated"
if ! verilator_coverage --annotate "$out/annotated" "$out/merged.dat" > "$out/annotate.log" 2>&1; then
  head -5 "$out/annotate.log"
  echo "coverage: FAILED, the merged data cannot be annotated"
  exit 1
fi

# every exclusion needs its reason on the comment line above it
exclusions=dv/coverage/sea_coverage.vlt
unexplained=$(awk '/^coverage_off/ && previous !~ /^\/\// {print FILENAME ":" FNR} {previous = $0}' \
  "$exclusions")
if [ -n "$unexplained" ]; then
  echo "coverage: FAILED, exclusions without a reason: $unexplained"
  exit 1
fi
grep '^coverage_off' "$exclusions" | sed 's/^/excluded: /'

mapfile -t design < <(find rtl -name '*.sv' ! -path 'rtl/check/*' | sort)
mapfile -t cover_files < <(find rtl/check -name 'sea_*_cover.sv' | sort)
python3 - "$out/merged.dat" "$PWD" "${#cover_files[@]}" "${cover_files[@]}" "${design[@]}" \
  << 'EOF' | tee "$out/report.txt"
import collections
import re
import sys

sys.path.insert(0, "scripts")
from mutants import UNIT_FILES

path, root = sys.argv[1], sys.argv[2] + "/"
count_of_cover_files = int(sys.argv[3])
cover_files = sys.argv[4:4 + count_of_cover_files]
design = sys.argv[4 + count_of_cover_files:]

# units as scripts/mutants.py draws them: the folders of rtl/, with the stride and walker files of
# rtl/pf and the maintenance sequencer of rtl/regs apart
unit_of_file = {name: unit for unit, names in UNIT_FILES.items() for name in names}


def unit_of(name):
    return unit_of_file.get(name, name.split("/")[1])


points = collections.defaultdict(int)
covers = collections.defaultdict(int)
bad = 0
with open(path) as data:
    for number, text in enumerate(data, 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
        if not match:
            print(f"FAIL unparsed line {number}: {text.strip()[:120]}")
            bad += 1
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        name = fields["f"].removeprefix(root).removeprefix("./")
        count = int(match.group(2))
        if fields["t"] == "user":
            # a point inside a generate block carries the block in its name
            label = re.split(r"\.|__DOT__", fields["h"])[-1]
            covers[label] += count
        elif name.startswith("rtl/") and not name.startswith("rtl/check/"):
            spans = fields.get("S", fields["l"])
            points[(name, int(fields["l"]), fields["n"], fields["t"], fields["o"], spans)] += count

# a line counts when any point whose statements span it ran, as in verilator_coverage's
# annotation; branches are if, else and ?: arms and case items
lines = collections.defaultdict(int)
units = collections.defaultdict(lambda: [0, 0, 0, 0])
for (name, _, _, kind, comment, spans), count in points.items():
    unit = unit_of(name)
    for span in spans.split(","):
        first, _, last = span.partition("-")
        for line in range(int(first), int(last or first) + 1):
            lines[(unit, name, line)] += count
    if kind == "branch" or comment in ("if", "else", "elsif", "case"):
        units[unit][2] += 1
        units[unit][3] += count > 0
for (unit, _, _), count in lines.items():
    units[unit][0] += 1
    units[unit][1] += count > 0


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


failed = bad
low = []
print(f"{'unit':12} {'lines':>22} {'branches':>22}")
total = [0, 0, 0, 0]
for unit in sorted(units):
    line_total, line_hit, branch_total, branch_hit = units[unit]
    total = [a + b for a, b in zip(total, units[unit])]
    line_share = share(line_hit, line_total)
    branch_share = share(branch_hit, branch_total)
    verdict = ""
    if line_share < 90.0 or branch_share < 90.0:
        verdict = " below 90%"
        low.append(unit)
    print(f"{unit:12} {line_hit:6} of {line_total:<6} {line_share:5.1f}% "
          f"{branch_hit:6} of {branch_total:<6} {branch_share:5.1f}%{verdict}")
line_share = share(total[1], total[0])
branch_share = share(total[3], total[2])
print(f"{'total':12} {total[1]:6} of {total[0]:<6} {line_share:5.1f}% "
      f"{total[3]:6} of {total[2]:<6} {branch_share:5.1f}%")
failed += len(low) + (line_share < 90.0) + (branch_share < 90.0) + (not points)
if not points:
    print("FAIL no rtl/ line or branch point in the data")

# continuous assignments carry no point, so such a file shows here as well as one no run compiled
for name in sorted(set(design) - {key[0] for key in points}):
    print(f"no points: {name}")

# every cover property of the cover modules, hit or not, and any other user point in the data
written = {}
for name in cover_files:
    with open(name) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    for label in re.findall(r"\b(\w+)\s*:\s*cover\s+property\b", text):
        written[label] = name
# points that no test reaches yet, each with its reason: reported, and not counted as failures
known = {}
with open("dv/coverage/known_misses.txt") as handle:
    for line in handle:
        line = line.strip()
        if line and not line.startswith("#"):
            label, _, reason = line.partition(" ")
            if not reason.strip():
                print(f"FAIL known miss {label} gives no reason")
                failed += 1
            known[label] = reason.strip()
missed = []
known_missed = []
for label in sorted(set(written) | set(covers)):
    count = covers.get(label)
    where = written.get(label, "not in rtl/check")
    if count is None or not count:
        state = "no data" if count is None else count
        if label in known:
            print(f"cover KNOWN MISS {label} ({where}, {state}): {known[label]}")
            known_missed.append(label)
        else:
            print(f"cover MISS {label} ({where}, {state})")
            missed.append(label)
    else:
        listed = " (listed as a known miss)" if label in known else ""
        print(f"cover hit  {label} ({where}, {count}){listed}")
for label in sorted(set(known) - set(written) - set(covers)):
    print(f"FAIL known miss {label} is no cover point")
    failed += 1
if not written:
    print("FAIL no cover property found in rtl/check")
    failed += 1
failed += len(missed)
print(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}% (target 90% in every unit), "
      f"{len(set(written) | set(covers)) - len(missed) - len(known_missed)} of "
      f"{len(set(written) | set(covers))} cover points hit, {len(known_missed)} known misses")
if low:
    print("coverage: units below 90%: " + " ".join(low))
if missed:
    print("coverage: missed points: " + " ".join(missed))
if known_missed:
    print("coverage: known misses: " + " ".join(known_missed))
print(f"coverage: {'FAILED' if failed else 'passed'}")
sys.exit(1 if failed else 0)
EOF
