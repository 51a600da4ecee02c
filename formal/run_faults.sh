#!/usr/bin/env bash
# ============================================================================
# run_faults.sh
# Plant each listed fault in a copy and rerun its proof
# ============================================================================

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/formal/faults
status=0
row=0

# An optional proof name limits the run to the faults of that proof
only=${1:-}

mkdir -p "$work"

# ----------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------

# A fault counts as caught when its proof finds a counterexample on the copy.
# A failed induction step alone is no counterexample, so an induction proof
# is rerun there as a bounded check of the depth given in the last column.
while IFS=$'\t' read -r proof file old new bmc_depth task_name; do
  case "$proof" in
    '#'* | '') continue ;;
  esac
  row=$((row + 1))
  if [ -n "$only" ] && [ "$proof" != "$only" ]; then
    continue
  fi
  copy=$work/$row
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/formal" "$copy/"

  if ! python3 - "$copy/$file" "$old" "$new" <<'PY'; then
import sys
path, old, new = sys.argv[1], sys.argv[2], sys.argv[3]
old = old.replace("\\n", "\n")
new = new.replace("\\n", "\n")
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
    printf 'fault   %-3s %-18s not applied, text not found once in %s\n' "$row" "$proof" "$file"
    status=1
    continue
  fi

  # A proof file with a task bmc runs that task, which leaves out the
  # induction invariants, so that the fault is seen by the property itself
  [ "${bmc_depth:-}" = - ] && bmc_depth=
  task=()
  [ -z "${task_name:-}" ] || task=("$task_name")
  if [ -n "${bmc_depth:-}" ]; then
    if grep -q '^bmc: depth ' "$copy/formal/$proof.sby"; then
      sed -i -e "s/^bmc: depth .*/bmc: depth $bmc_depth/" "$copy/formal/$proof.sby"
      task=(bmc)
    else
      sed -i -e 's/^mode prove$/mode bmc/' -e "s/^depth .*/depth $bmc_depth/" "$copy/formal/$proof.sby"
    fi
  fi

  label=$proof
  [ -z "${task_name:-}" ] || label=$proof:$task_name

  (cd "$copy/formal" && sby -f -d "$copy/run" "$proof.sby" "${task[@]}" > "$copy/run.log" 2>&1)
  result=$(awk '{ print $1 }' "$copy/run/status" 2>/dev/null)
  if [ "${result:-ERROR}" = FAIL ]; then
    failed=$(grep -o 'failed assertion [^ ]*' "$copy/run.log" | head -n 1 | sed 's/.*\.//')
    printf 'fault   %-3s %-26s caught  %s by %s\n' "$row" "$label" "$file" "$failed"
  else
    printf 'fault   %-3s %-26s MISSED  %s (%s)\n' "$row" "$label" "$file" "${result:-ERROR}"
    status=1
  fi
done < "$root/formal/faults.tsv"

exit $status
