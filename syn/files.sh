#!/usr/bin/env bash
# =============================================================================
# files.sh : synthesis source list, checkers left out
# =============================================================================
# Expands the -f lines of a file list (rtl/sgof.f unless one is named) and
# drops the bound checker modules.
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
expand < "${1:-rtl/sgof.f}"
