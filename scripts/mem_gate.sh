#!/usr/bin/env bash
# usage: scripts/mem_gate.sh <gigabytes> [--cores N] command [argument ...]
# runs the command once its gigabytes fit beside the other gated commands of make lint, elab,
# test, coverage and mutants, and its cores beside the other commands that ask for cores; a
# command alone always runs, whatever it asks for
set -u

need=$1
shift
cores=0
if [ "${1:-}" = --cores ]; then
  cores=$2
  shift 2
fi
gate=${SEA_GATE_DIR:-$(cd "$(dirname "$0")/.." && pwd)/build/gate}
mkdir -p "$gate"
memory_gb=$(awk '/^MemTotal:/ { print int($2 / 1048576) }' /proc/meminfo)
# simulations, the shell and the page cache keep the last 3 GB
budget=${SEA_MEMORY_GB:-$((memory_gb > 6 ? memory_gb - 3 : memory_gb))}
core_budget=${SEA_CORES:-$(nproc)}

# holders: "pid share", one a line, gigabytes in holders and cores in cores; a holder whose
# process has ended frees its share
read_ledger() {
  local pid size
  taken=0
  live=()
  if [ -f "$1" ]; then
    while read -r pid size; do
      if kill -0 "$pid" 2> /dev/null; then
        live+=("$pid $size")
        taken=$((taken + size))
      fi
    done < "$1"
  fi
}

exec {lock}> "$gate/lock"
waited=0
while true; do
  flock "$lock"
  read_ledger "$gate/holders"
  held=("${live[@]}")
  used=$taken
  read_ledger "$gate/cores"
  busy=("${live[@]}")
  running=$taken

  # compiles whose memory fits and that wait for cores, in waiting as "pid gigabytes"; a command
  # without memory of its own (a test run) gives way to them, or the runs that free one core at
  # a time would hold off a compile of several jobs for good
  read_ledger "$gate/waiting"
  queued=()
  compile_waits=0
  for entry in "${live[@]}"; do
    [ "${entry%% *}" = "$$" ] && continue
    queued+=("$entry")
    [ $((used + ${entry#* })) -le "$budget" ] && compile_waits=1
  done

  memory_fits=0
  if [ "$need" -eq 0 ] || [ ${#held[@]} -eq 0 ] || [ $((used + need)) -le "$budget" ]; then
    memory_fits=1
  fi
  cores_fit=0
  if [ "$cores" -eq 0 ] || [ ${#busy[@]} -eq 0 ] || [ $((running + cores)) -le "$core_budget" ]; then
    cores_fit=1
  fi
  [ "$cores" -gt 0 ] && [ "$need" -eq 0 ] && [ "$compile_waits" -eq 1 ] && cores_fit=0

  if [ "$memory_fits" -eq 1 ] && [ "$cores_fit" -eq 1 ]; then
    [ "$need" -gt 0 ] && held+=("$$ $need")
    [ "$cores" -gt 0 ] && busy+=("$$ $cores")
  elif [ "$memory_fits" -eq 1 ] && [ "$need" -gt 0 ]; then
    queued+=("$$ $need")
  fi
  printf '%s\n' "${held[@]}" > "$gate/holders"
  printf '%s\n' "${busy[@]}" > "$gate/cores"
  printf '%s\n' "${queued[@]}" > "$gate/waiting"
  flock -u "$lock"
  [ "$memory_fits" -eq 1 ] && [ "$cores_fit" -eq 1 ] && break

  if [ "$waited" -eq 0 ] && [ "$need" -gt 0 ]; then
    echo "memory gate: waiting for $need GB and $cores cores, $used of $budget GB and $running of" \
      "$core_budget cores taken" >&2
  fi
  waited=1
  sleep 1
done
exec {lock}>&-

# the command keeps this process id, so its share is freed when it ends
exec "$@"
