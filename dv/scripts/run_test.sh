#!/usr/bin/env bash
# ============================================================================
# run_test.sh : run one test command and record its result
# ============================================================================
# usage: run_test.sh RESULT_DIR NAME TIMEOUT_S COMMAND...
set -u
dir=$1 name=$2 limit=$3
shift 3
mkdir -p "$dir"
log="$dir/$name.log"
if timeout "$limit" "$@" >"$log" 2>&1; then
  if grep -q "^TEST PASS" "$log"; then
    echo PASS >"$dir/$name.result"
  else
    echo "FAIL no pass line" >"$dir/$name.result"
  fi
else
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "FAIL wall-clock time-out" >"$dir/$name.result"
  else
    echo "FAIL exit $rc" >"$dir/$name.result"
  fi
fi
printf '%-40s %s\n' "$name" "$(cat "$dir/$name.result")"

# A failing test fails its own make target. make test runs every test with
# ASL_TEST_RECORD_ONLY set and leaves the verdict to summary.sh, which knows
# the listed failures.
grep -q '^PASS' "$dir/$name.result" && exit 0
[ -n "${ASL_TEST_RECORD_ONLY:-}" ] && exit 0
exit 1
