#!/usr/bin/env bash
# ============================================================================
# run.sh
# Build and run the rumur protocol models
# ============================================================================

set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${root}/build/model"
limit=300
threads=2
status=0

for tool in rumur cc timeout; do
  if ! command -v "${tool}" > /dev/null; then
    echo "model: ${tool} not found" >&2
    exit 1
  fi
done
mkdir -p "${build}"

# ----------------------------------------------------------------------------
# One checker run
# ----------------------------------------------------------------------------

# check NAME SOURCE BOUND EXPECT [SED-EXPRESSION ...]
# BOUND is a search depth, or 0 for the full state space. EXPECT is "pass",
# or the text of the property that must fail.
check() {
  local name="$1" source="$2" bound="$3" expect="$4"
  shift 4
  local model="${build}/${name}.m"
  local log="${build}/${name}.log"
  local edits=()
  local expr
  for expr in "$@"; do
    edits+=(-e "${expr}")
  done
  if [ ${#edits[@]} -gt 0 ]; then
    sed "${edits[@]}" "${source}" > "${model}"
  else
    cp "${source}" "${model}"
  fi

  # Liveness is only checked on the full state space.
  local deadlock=off
  if [ "${bound}" -ne 0 ]; then
    sed -i '/^liveness/,/;$/d' "${model}"
    deadlock=stuck
  fi

  if ! rumur --quiet --threads "${threads}" --bound "${bound}" \
      --deadlock-detection "${deadlock}" \
      --output "${build}/${name}.c" "${model}" ||
     ! cc -O2 -mcx16 -o "${build}/${name}" "${build}/${name}.c" -lpthread; then
    printf '%-20s %6s %12s %6s  %s\n' "${name}" "${bound}" "-" "-" "FAIL (build)"
    status=1
    return
  fi

  local start end rc states verdict
  start=$(date +%s)
  timeout "${limit}" "${build}/${name}" > "${log}" 2>&1
  rc=$?
  end=$(date +%s)
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "${log}" | tail -1)

  if [ "${rc}" -eq 124 ]; then
    verdict="FAIL (time limit ${limit} s)"
    status=1
  elif [ "${expect}" = "pass" ]; then
    if [ "${rc}" -eq 0 ] && grep -q "No error found" "${log}"; then
      verdict="PASS, every property held"
    else
      verdict="FAIL ($(grep -m1 -E 'failed|Assertion|undefined' "${log}" | sed 's/^[[:space:]]*//'))"
      status=1
    fi
  else
    if [ "${rc}" -ne 0 ] && grep -q -F "${expect}" "${log}"; then
      verdict="PASS, counterexample found (${expect})"
    else
      verdict="FAIL (expected counterexample not found: ${expect})"
      status=1
    fi
  fi
  printf '%-20s %6s %12s %6s  %s\n' "${name}" "${bound}" "${states:--}" \
    "$((end - start))" "${verdict}"
}

fault() {
  echo "s/^  $1 *: true;/  $1 : false;/"
}

msg="${root}/model/kd_msg.m"
pipe="${root}/model/kd_pipe.m"
roles='s/^  ROLES : false;/  ROLES : true;/'
one_core='s/^  CORES        : 2;/  CORES        : 1;/'

printf '%-20s %6s %12s %6s  %s\n' "model" "depth" "states" "time" "result"

# ----------------------------------------------------------------------------
# Corrected rules
# ----------------------------------------------------------------------------

check kd_pipe            "${pipe}" 0  pass
# Either half of the fix of review row 21 closes the case alone
check pipe_stamp_p4_only "${pipe}" 0  pass "$(fault FIX_STAMP_AT_P3)"
check pipe_no_p4_clear   "${pipe}" 0  pass "$(fault FIX_CLEAR_AT_P4)"
check kd_msg_one_core    "${msg}"  17 pass "${one_core}"
check kd_msg_two_core    "${msg}"  9  pass
check kd_msg_directed    "${msg}"  18 pass "${roles}"

# ----------------------------------------------------------------------------
# Earlier rules, each of which must fail
# ----------------------------------------------------------------------------

check pipe_load_no_hold  "${pipe}" 0  "same-address order per source" \
  "$(fault FIX_LOAD_HOLDS_SET)"
check pipe_fill_epoch_p4 "${pipe}" 0  "fresh system line newer than last acquire" \
  "$(fault FIX_FILL_SAMPLES_P4)"
check pipe_stamp_at_p4   "${pipe}" 0  "fresh system line newer than last acquire" \
  "$(fault FIX_STAMP_AT_P3)" "$(fault FIX_CLEAR_AT_P4)"
check pipe_answer_early  "${pipe}" 0  "fresh system line newer than last acquire" \
  "$(fault FIX_ANSWER_AFTER_ADVANCE)"
# The registered clear alone, without the reader's view of the acquire in P3
check pipe_clear_late    "${pipe}" 0  "fresh system line newer than last acquire" \
  "$(fault FIX_STAMP_AT_P3)" "$(fault FIX_CLEAR_SHADOW)"
check msg_l1_hit_scoped  "${msg}"  0  "load returned a value older than allowed" \
  "$(fault FIX_L1_SCOPED_LOADS)" "${one_core}"
check msg_journal_dirty  "${msg}"  0  "journaled or walked" \
  "$(fault FIX_JOURNAL_ANY_OP)"
check msg_far_overtakes  "${msg}"  0  "atomic returned a value older than allowed" \
  "$(fault FIX_FAR_WAITS_WB)" "${one_core}"
check msg_target_rejoin  "${msg}"  0  "same-address order per source" \
  "$(fault FIX_TARGETS_FRESH)" "${roles}"
check msg_store_keeps_f  "${msg}"  0  "fresh system line newer than last acquire" \
  "$(fault FIX_STORE_CLEARS_F)" "${one_core}"
check msg_forward_join   "${msg}"  0  "fresh system line newer than last acquire" \
  "$(fault FIX_FORWARD_REFETCH)" "${roles}"

exit "${status}"
