#!/usr/bin/env bash
# ============================================================================
# run_one.sh : run one mutant against its test in a tree copy
# ============================================================================
# usage: run_one.sh ID RESULT_DIR [BUILD_DIR]
set -u
id=$1 results=$2 build=${3:-build}
tree=$build/mutants/$id
rm -rf "$tree" && mkdir -p "$tree" "$results"
tree=$(cd "$tree" && pwd)

# build folders at the top of the tree stay out of the copy
tar --exclude='./build*' --exclude=./.git -cf - . | tar -xf - -C "$tree"
test=$(awk -F'\t' -v id="$id" '$1 == id { print $9 }' dv/mutants/mutants.tsv)
case "$test" in
  test-?*) ;;
  *) echo "FAIL no test named for $id" >"$results/mutant_$id.result"
     printf '%-12s %s\n' "mutant_$id" "$(cat "$results/mutant_$id.result")"
     exit 0 ;;
esac
if ! python3 dv/mutants/mutate.py apply "$id" "$tree"; then
  echo "FAIL line gone" >"$results/mutant_$id.result"
  exit 0
fi
make -C "$tree" -s "$test" BUILD=build JOBS=1 >"$results/mutant_$id.log" 2>&1
name=${test#test-}
verdict=$(cat "$tree/build/results/$name.result" 2>/dev/null || echo "FAIL no result")
# Only a failing check counts as a kill: a build error, a crash or a
# wall-clock time-out does not.
case "$verdict" in
  PASS*) echo "FAIL survived $test" >"$results/mutant_$id.result" ;;
  "FAIL no pass line"|"FAIL exit 1"|"FAIL exit 2") echo "PASS killed by $test" >"$results/mutant_$id.result" ;;
  *) echo "FAIL not killed by the test ($verdict)" >"$results/mutant_$id.result" ;;
esac
printf '%-12s %s\n' "mutant_$id" "$(cat "$results/mutant_$id.result")"
