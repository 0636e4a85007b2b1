#!/usr/bin/env bash
# Expand a Verilator-style file list into the plain file names the layout flow takes.
set -euo pipefail
expand() {
  while read -r line; do
    line="${line%%//*}"
    [ -z "${line// }" ] && continue
    case "$line" in
      -f\ *) expand < "${line#-f }" ;;
      -*|+*) ;;
      *) echo "$PWD/$line" ;;
    esac
  done
}
expand < "$1" | tr '\n' ' '
