#!/usr/bin/env bash
# ============================================================================
# summary.sh : count test results against the known-failure list
# ============================================================================
# usage: summary.sh RESULT_DIR TARGET...
set -u
dir=$1
shift
known=dv/known_failures.txt
if [ $# -eq 0 ]; then
  echo "no targets to summarise"
  echo "0 passed, 1 failed"
  exit 1
fi
pass=0 fail=0 xfail=0 xpass=0
for target in "$@"; do
  name=${target#test-}
  name=${name#formal-}
  name=${name/mutant-/mutant_}
  result=$(cat "$dir/$name.result" 2>/dev/null || echo "FAIL no result")
  listed=0
  grep -q "^$name " "$known" 2>/dev/null && listed=1
  case "$result" in
    PASS*) if [ $listed -eq 1 ]; then xpass=$((xpass + 1)); echo "unexpected pass (still listed as known failure): $name"; fi
           pass=$((pass + 1)) ;;
    *)     if [ $listed -eq 1 ]; then xfail=$((xfail + 1)); echo "known failure: $name ($result)"
           else fail=$((fail + 1)); echo "FAILED: $name ($result), log $dir/$name.log"; fi ;;
  esac
done
echo "known failures: $xfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$xpass" -eq 0 ]
