#!/bin/bash
# Tally test results written by the run_<name> rules; a missing result is a failure. A test in
# dv/known_failures.txt is reported and not counted only if its run's first error names the text
# listed for it; any other failure of it counts (see doc/known_issues.rst).
build=$1; shift
pass=0; fail=0; kfail=()
for t in "$@"; do
  r=$(head -n1 "$build/$t/result" 2>/dev/null)
  if [ "$r" = "PASS" ]; then pass=$((pass+1)); echo "PASS $t"; continue; fi
  known=$(awk -v t="$t" '!/^#/ && $1 == t { sub(/:$/, "", $2); print $2; exit }' dv/known_failures.txt 2>/dev/null)
  first=""
  # a run that ended with an error code, not a build or pcap failure or a time-out (124)
  if [ -n "$known" ] && [[ "$r" == "FAIL rc="* ]] && [ "$r" != "FAIL rc=124" ]; then
    first=$(grep -m1 -E '%Error|Assertion failed|^ERROR|TEST FAILED' "$build/$t/run.log" 2>/dev/null)
  fi
  if [ -n "$known" ] && [[ "$first" == *"$known"* ]]; then
    kfail+=("$t"); echo "KNOWN FAILURE $t ($known)"
  else
    fail=$((fail+1)); echo "FAIL $t (${r:-no result}${first:+: $first})"
  fi
done
grep -h '^MEASURED' "$build"/*/result 2>/dev/null
[ ${#kfail[@]} -gt 0 ] && echo "known failures, not counted below: ${kfail[*]} (doc/known_issues.rst)"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
