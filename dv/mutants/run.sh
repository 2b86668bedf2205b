#!/usr/bin/env bash
# Applies each listed mutant of mutants.tsv to a copy of the tree and runs the test named in its row.
# Usage: run.sh ID...   A mutant is killed when its test fails; a build error is not a kill.
# The build and run logs of each are left as ID.build.log and ID.run.log.
# The test is a unit test, scan (the scan-core tests) or top-NAME (one top-level test).
set -uo pipefail
# The copies build without coverage and with their own job counts, so the variables of a calling
# make (TEST_COVERAGE=1 under make ci) are not passed on.
unset MAKEFLAGS MFLAGS MAKEOVERRIDES MAKELEVEL TEST_COVERAGE TOP_JOBS
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-$root/build}/mutants
mkdir -p "$build"
status=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ file line _ old new test <<< "$row"
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/tools" "$root/Makefile" "$copy/"
  # the drawn line is found by its text, since edits above it move it
  hits=$(grep -nxF -- "$old" "$root/$file" | cut -d: -f1)
  if [ "$(printf '%s\n' "$hits" | grep -c .)" -ne 1 ]; then
    echo "$id line gone or not unique"
    status=1
    continue
  fi
  awk -v n="$hits" -v text="$new" 'NR == n { print text; next } { print }' "$root/$file" > "$copy/$file"
  mkdir -p "$copy/build/scan/small" "$copy/build/test"
  if [ "$test" = scan ]; then
    build_target=(-f dv/scan/Makefile "BUILD=$copy/build/scan" small-build)
    run_target=(-f dv/scan/Makefile "BUILD=$copy/build/scan" small)
  elif [ "${test#top-}" != "$test" ]; then
    # a top-level test builds the whole harness in the copy
    build_target=(BUILD=build TOP_JOBS="${MUTANT_TOP_JOBS:-2}" top-build)
    run_target=(BUILD=build TOP_KNOWN_FAIL= "$test")
  else
    build_target=(BUILD=build "build/test/$test/V$(awk -v k="TOP_$test" '$1 == k { print $3 }' "$root/dv/tests.mk")")
    run_target=(BUILD=build KNOWN_FAIL= "build/test/$test.pass")
  fi
  if ! make -s -C "$copy" "${build_target[@]}" > "$build/$id.build.log" 2>&1; then
    echo "$id build error"
    status=1
  elif make -s -C "$copy" "${run_target[@]}" > "$build/$id.run.log" 2>&1; then
    echo "$id survived ($test)"
    status=1
  else
    echo "$id killed ($test)"
  fi
  # only the logs are kept, since each copy holds a whole build
  rm -rf "$copy"
done
exit $status
