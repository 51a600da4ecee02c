#!/usr/bin/env bash
# ============================================================================
# lint.sh
# Verilator, slang and Verible checks on every build
# ============================================================================

set -uo pipefail

read -r -a tops <<< "${LINT_TOPS:?LINT_TOPS is empty}"
configs=("full:" "formal:-DKD_CFG_FORMAL" "reduced:-DKD_CFG_REDUCED")
units=()
if [[ -f rtl/kd_units.f ]]; then
  units=(-f rtl/kd_units.f)
fi
status=0

# ----------------------------------------------------------------------------
# Verilator and slang
# ----------------------------------------------------------------------------

for config in "${configs[@]}"; do
  name=${config%%:*}
  define=${config#*:}
  for ram in sim asap7; do
    files=(-f rtl/kd_prim.f -f "rtl/kd_ram_${ram}.f" "${units[@]}")
    for top in "${tops[@]}"; do
      result=ok
      if ! verilator --lint-only -Wall +incdir+rtl lint/verilator.vlt ${define} \
        "${files[@]}" --top-module "${top}"; then
        result=FAILED
      fi
      if ! slang -q -Werror ${define} "${files[@]}" --top "${top}"; then
        result=FAILED
      fi
      [[ ${result} == ok ]] || status=1
      printf 'lint    %-8s %-6s %-24s %s\n' "${name}" "${ram}" "${top}" "${result}"
    done
  done
done

# ----------------------------------------------------------------------------
# Formatting
# ----------------------------------------------------------------------------

mapfile -t sources < <(find rtl dv -name '*.sv' -o -name '*.svh' | sort)
unformatted=0
for source in "${sources[@]}"; do
  if ! verible-verilog-format --flagfile=.verible-format --verify "${source}" > /dev/null 2>&1; then
    printf 'format  %s needs make format\n' "${source}"
    unformatted=$((unformatted + 1))
  fi
done
printf 'format  %d of %d files unformatted\n' "${unformatted}" "${#sources[@]}"
[[ ${unformatted} -eq 0 ]] || status=1

exit ${status}
