#!/usr/bin/env bash
# ============================================================================
# syn_sources.sh
# Source files of nested file lists for synthesis
# ============================================================================

set -euo pipefail

# Include paths and the macro models under dv/ are left out, because the
# flow reads the macros from their liberty views.
expand_list() {
  local line
  while IFS= read -r line || [[ -n "$line" ]]; do
    line="${line%%//*}"
    line="${line#"${line%%[![:space:]]*}"}"
    line="${line%"${line##*[![:space:]]}"}"
    case "$line" in
      "" | +* | dv/*) ;;
      "-f "*) expand_list "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

for list in "$@"; do
  expand_list "$list"
done
