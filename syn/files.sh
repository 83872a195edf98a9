#!/usr/bin/env bash
# =============================================================================
# files.sh : synthesis source list, checkers left out
# =============================================================================
# Expands the -f lines of rtl/sgof.f and drops the bound checker modules.
cd "$(dirname "$0")/.."
expand() {
  while read -r line; do
    case "$line" in
      "-f "*) expand < "${line#-f }" ;;
      *_chk.sv) ;;
      "") ;;
      *) echo "$line" ;;
    esac
  done
}
expand < rtl/sgof.f
