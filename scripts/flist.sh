#!/usr/bin/env bash
# expands a verilator-style file list with nested -f into plain paths
set -euo pipefail

expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    line=${line%%//*}
    [ -z "${line// /}" ] && continue
    case "$line" in
      -f\ *) expand < "${line#-f }" ;;
      +*|-*) ;;
      *) echo "$line" ;;
    esac
  done
}

for list in "$@"; do
  expand < "$list"
done
