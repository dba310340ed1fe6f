#!/usr/bin/env bash
# ============================================================================
# verilator.sh : run Verilator after making its output folder
# ============================================================================
# Verilator creates only the last level of --Mdir, so a build in a fresh
# clone needs the parents made first.
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  if [ "${args[$i]}" = "--Mdir" ] && [ $((i + 1)) -lt ${#args[@]} ]; then
    mkdir -p "${args[$((i + 1))]}"
  fi
done
exec verilator "$@"
