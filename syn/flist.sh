#!/usr/bin/env bash
# Expand a Verilator file list (-f and +incdir) into absolute source paths
set -euo pipefail
root=$1
list=$2
expand() {
  local line
  while read -r line; do
    case "$line" in
      '' | '#'* | +incdir*) ;;
      -f\ *) expand "${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done < "$root/$1"
}
expand "$list" | tr '\n' ' '
