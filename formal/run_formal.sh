#!/usr/bin/env bash
# ============================================================================
# run_formal.sh
# Run the listed proofs side by side under time limits
# ============================================================================

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/formal
list=$root/formal/proofs.list
jobs=${FORMAL_JOBS:-3}
status=0

mkdir -p "$work"
cd "$root/formal" || exit 1

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------

# sby reads the files it copies relative to the current folder, so every run
# starts here. The limit is CPU seconds per process, so a loaded machine does
# not fail a proof that would finish, and four times the limit of wall time
# still ends a run that hangs. A limit reached, an error or an undecided
# engine is a failure.
# A proof may be listed once per task, so its files are named after both.
run_proof() {
  local name=$1 task=$2 limit=$3
  local key=$name label=$name
  local task_args=()
  if [ "$task" != - ]; then
    task_args=("$task")
    key=$name.$task
    label=$name:$task
  fi
  local dir=$work/$key log=$work/$key.log result mode depth reach verdict times

  TIMEFORMAT='%R %U %S'
  {
    time {
      (
        ulimit -t "$limit"
        timeout --kill-after=30 $((4 * limit)) \
          sby -f -d "$dir" "$name.sby" "${task_args[@]}"
      ) > "$log" 2>&1
      echo $? > "$work/$key.rc"
    }
  } 2> "$work/$key.time"
  read -r wall user system < <(tail -n 1 "$work/$key.time")

  result=$(awk '{ print $1 }' "$dir/status" 2>/dev/null)
  result=${result:-ERROR}
  mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2>/dev/null)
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
  elif [ "$(cat "$work/$key.rc")" = 124 ] || [ "$result" = TIMEOUT ]; then
    verdict="FAIL (TIMEOUT after $((4 * limit)) s of wall time, see build/formal/$key.log)"
  elif grep -q "returncode=-9\|returncode=-24" "$log"; then
    verdict="FAIL (CPU limit of $limit s per process, see build/formal/$key.log)"
  else
    verdict="FAIL ($result, see build/formal/$key.log)"
  fi
  times=$(awk -v w="$wall" -v u="$user" -v s="$system" \
    'BEGIN { printf "%6.0f s wall %6.0f s cpu", w, u + s }')
  printf 'formal  %-26s %-6s %-10s %s  %s\n' "$label" "$mode" "$reach" "$times" "$verdict" \
    > "$work/$key.result"
}

# ----------------------------------------------------------------------------
# Proofs, at most $jobs at a time
# ----------------------------------------------------------------------------

keys=()
while read -r name task limit; do
  case "$name" in
    '#'* | '') continue ;;
  esac
  if [ -n "${FORMAL_PROOFS:-}" ] && ! [[ " $FORMAL_PROOFS " == *" $name "* ]]; then
    continue
  fi
  key=$name
  [ "$task" = - ] || key=$name.$task
  keys+=("$key")
  rm -f "$work/$key.result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "$name" "$task" "$limit" &
done < "$list"
wait

total_cpu=0
for key in "${keys[@]}"; do
  if [ -f "$work/$key.result" ]; then
    cat "$work/$key.result"
    grep -q ' PASS$' "$work/$key.result" || status=1
  else
    printf 'formal  %-26s no result\n' "$key"
    status=1
  fi
  read -r _ user system < <(tail -n 1 "$work/$key.time" 2>/dev/null || echo "0 0 0")
  total_cpu=$(awk -v t="$total_cpu" -v u="${user:-0}" -v s="${system:-0}" 'BEGIN { print t + u + s }')
done
printf 'formal  total cpu %.0f s\n' "$total_cpu"

exit $status
