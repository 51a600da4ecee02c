#!/usr/bin/env bash
# ============================================================================
# run_equiv.sh
# Prove waived mutants equal to the original design
# ============================================================================

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/formal/equiv
status=0

mkdir -p "$work"

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

# Each mutant with a proof in formal/equiv is planted in a copy, from its row
# of dv/mutants.tsv, and its module is renamed so the miter can hold both.
for script in "$root"/formal/equiv/m*.sby; do
  [ -e "$script" ] || continue
  id=$(basename "${script%.*}")
  if [ -n "${1:-}" ] && [ "$id" != "$1" ]; then
    continue
  fi
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants.tsv")
  file=$(printf '%s' "$row" | cut -f3)
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy/mutant"
  cp -r "$root/rtl" "$copy/"

  if ! python3 - "$root/$file" "$copy/mutant/$(basename "$file")" "$row" <<'PY'; then
import re, sys
source, target, row = sys.argv[1:4]
fields = row.split("\t")
number, old, new = int(fields[3]), fields[4], fields[5]
lines = open(source).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new)
text = re.sub(r"^module (\w+)", r"module \1_mutant", "\n".join(lines), count=1, flags=re.M)
open(target, "w").write(text)
PY
    printf 'equiv   %-6s not planted, old text not at line in %s\n' "$id" "$file"
    status=1
    continue
  fi

  cp "$script" "$root"/formal/equiv/*_miter.sv "$copy/"
  (cd "$copy" && sby -f -d run "$(basename "$script")" > run.log 2>&1)
  verdict=$(awk '{ print $1 }' "$copy/run/status" 2>/dev/null)
  verdict=${verdict:-ERROR}
  [ "$verdict" = PASS ] || status=1
  printf 'equiv   %-6s %-28s %s\n' "$id" "$file" "$verdict"
done

exit $status
