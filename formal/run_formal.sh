#!/usr/bin/env bash
# ============================================================================
# run_formal.sh
# Run every proof and summarize one line each
# ============================================================================

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/formal
status=0

mkdir -p "$work"
cd "$root/formal" || exit 1

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# sby reads the files it copies relative to the current folder, so every run
# starts here. A timeout, an error or an undecided engine counts as a failure.
for sby_file in ${FORMAL_PROOFS:-*.sby}; do
  name=${sby_file%.sby}

  # A file with tasks runs its default task, and config.sby holds the
  # options that task resolved to
  sby -f -d "$work/$name" "$sby_file" > "$work/$name.log" 2>&1
  result=$(awk '{ print $1 }' "$work/$name/status" 2>/dev/null)
  result=${result:-ERROR}
  mode=$(awk '$1 == "mode" { print $2 }' "$work/$name/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$work/$name/config.sby" 2>/dev/null)

  if [ -z "$mode" ]; then
    mode="?"
    reach="-"
  elif [ "$mode" = prove ]; then
    reach="unbounded"
  else
    reach="depth ${depth:-20}"
  fi

  if [ "$result" = PASS ]; then
    verdict=PASS
  else
    verdict="FAIL ($result, see build/formal/$name.log)"
    status=1
  fi
  printf 'formal  %-18s %-6s %-10s %s\n' "$name" "$mode" "$reach" "$verdict"
done

exit $status
