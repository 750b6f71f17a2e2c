#!/usr/bin/env bash
# merge the coverage data that SEA_COVERAGE=1 make test left, and report rtl/ lines, branches and
# cover points; fails without data, on an unreadable file, below 90% or on a missed cover point
set -uo pipefail
cd "$(dirname "$0")/.."

out=build/coverage
mkdir -p "$out"
rm -f "$out"/merged.dat "$out"/report.txt

# one data folder per runner of make test
folders=(build/vbank/coverage build/common/coverage build/devmem/coverage
  build/agent/host_agent/coverage build/maint/coverage build/pf_stride/coverage
  build/pf_walker/coverage build/vport/coverage build/regs/coverage)
for corner in h_small h_default h_large h_m8 h_b8m8 h_b8p8m8 d_small d_default d_large; do
  folders+=("build/dv_top_cov/$corner/coverage")
done

files=()
missing=0
for folder in "${folders[@]}"; do
  mapfile -t found < <(find "$folder" -name '*.dat' 2> /dev/null | sort)
  echo "data: $folder, ${#found[@]} files"
  if [ "${#found[@]}" -eq 0 ]; then
    echo "FAIL no coverage data in $folder (run SEA_COVERAGE=1 make test first)"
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
python3 - "$out/merged.dat" "$PWD" "${design[@]}" << 'EOF' | tee "$out/report.txt"
import collections
import re
import sys

path, root = sys.argv[1], sys.argv[2] + "/"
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
            label = fields["h"].rsplit(".", 1)[-1]
            covers[(name, label)] += count
        elif name.startswith("rtl/") and not name.startswith("rtl/check/"):
            spans = fields.get("S", fields["l"])
            points[(name, int(fields["l"]), fields["n"], fields["t"], fields["o"], spans)] += count

# a line counts when any point whose statements span it ran, as in verilator_coverage's
# annotation; branches are if, else and ?: arms and case items
lines = collections.defaultdict(int)
units = collections.defaultdict(lambda: [0, 0, 0, 0])
for (name, _, _, kind, comment, spans), count in points.items():
    unit = name.split("/")[1]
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
    return 100.0 * hit / total if total else 0.0


print(f"{'unit':12} {'lines':>16} {'branches':>16}")
total = [0, 0, 0, 0]
for unit in sorted(units):
    line_total, line_hit, branch_total, branch_hit = units[unit]
    total = [a + b for a, b in zip(total, units[unit])]
    print(f"{unit:12} {line_hit:6}/{line_total:<6} {share(line_hit, line_total):5.1f}% "
          f"{branch_hit:6}/{branch_total:<6} {share(branch_hit, branch_total):5.1f}%")
line_share = share(total[1], total[0])
branch_share = share(total[3], total[2])
print(f"{'total':12} {total[1]:6}/{total[0]:<6} {line_share:5.1f}% "
      f"{total[3]:6}/{total[2]:<6} {branch_share:5.1f}%")

# continuous assignments carry no point, so such a file shows here as well as one no run compiled
for name in sorted(set(sys.argv[3:]) - {key[0] for key in points}):
    print(f"no points: {name}")

missed = 0
for (name, label), count in sorted(covers.items()):
    print(f"cover {'hit ' if count else 'MISS'} {label} ({name}, {count})")
    missed += count == 0
failed = bad + missed + (line_share < 90.0) + (branch_share < 90.0) + (not covers)
if not covers:
    print("FAIL no cover point in the data")
print(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}% (target 90%), "
      f"{len(covers) - missed} of {len(covers)} cover points hit, "
      f"{'FAILED' if failed else 'passed'}")
sys.exit(1 if failed else 0)
EOF
