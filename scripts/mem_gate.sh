#!/usr/bin/env bash
# usage: scripts/mem_gate.sh <gigabytes> command [argument ...]
# runs the command once its gigabytes fit beside the other gated commands of make lint, elab,
# test, coverage and mutants; a command alone always runs, whatever it asks for
set -u

need=$1
shift
gate=${SEA_GATE_DIR:-$(cd "$(dirname "$0")/.." && pwd)/build/gate}
mkdir -p "$gate"
memory_gb=$(awk '/^MemTotal:/ { print int($2 / 1048576) }' /proc/meminfo)
# simulations, the shell and the page cache keep the last 3 GB
budget=${SEA_MEMORY_GB:-$((memory_gb > 6 ? memory_gb - 3 : memory_gb))}

# holders: "pid gigabytes", one a line; a holder whose process has ended frees its share
ledger=$gate/holders
exec {lock}> "$gate/lock"
waited=0
while true; do
  flock "$lock"
  used=0
  live=()
  if [ -f "$ledger" ]; then
    while read -r pid size; do
      if kill -0 "$pid" 2> /dev/null; then
        live+=("$pid $size")
        used=$((used + size))
      fi
    done < "$ledger"
  fi
  if [ ${#live[@]} -eq 0 ] || [ $((used + need)) -le "$budget" ]; then
    live+=("$$ $need")
    printf '%s\n' "${live[@]}" > "$ledger"
    flock -u "$lock"
    break
  fi
  printf '%s\n' "${live[@]}" > "$ledger"
  flock -u "$lock"
  if [ "$waited" -eq 0 ]; then
    echo "memory gate: waiting for $need GB, $used of $budget GB taken" >&2
  fi
  waited=1
  sleep 3
done
exec {lock}>&-

# the command keeps this process id, so its share is freed when it ends
exec "$@"
