#!/bin/bash
# make coverage: merge build/<test>/coverage.dat of every test (make COVERAGE=1 test) and report
# the RTL line and branch figures, waivers and cover points (dv/scripts/coverage_report.py).
set -u
build=$1; shift
out=$build/coverage
rm -rf "$out"; mkdir -p "$out"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
dats=(); : > "$out/missing.txt"
for t in "$@"; do
  r=$(head -n1 "$build/$t/result" 2>/dev/null)
  if [ -f "$build/$t/coverage.dat" ]; then
    dats+=("$build/$t/coverage.dat")
  elif [ -z "$r" ]; then
    echo "no coverage data from $t: it has no result (not run)" >> "$out/missing.txt"
  elif [ "$r" != PASS ] && grep -qx "$t" <<< "$known"; then
    # an assertion failure stops the simulator before it writes coverage.dat
    echo "no coverage data from $t: known failure ($r), listed in dv/known_failures.txt"
  else
    echo "no coverage data from $t ($r; was it run with make COVERAGE=1 test?)" >> "$out/missing.txt"
  fi
done
echo "coverage data from ${#dats[@]} of $# tests"
[ ${#dats[@]} -gt 0 ] || { echo "COVERAGE FAIL: no coverage data; run make COVERAGE=1 test"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 ||
  { cat "$out/merge.log"; echo "COVERAGE FAIL: verilator_coverage merge"; exit 1; }
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" > /dev/null 2>&1 ||
  { echo "COVERAGE FAIL: verilator_coverage --write-info"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" 2>&1 || { echo "COVERAGE FAIL: verilator_coverage --annotate"; exit 1; }
python3 dv/scripts/coverage_report.py --merged "$out/merged.dat" --waivers dv/coverage_waivers.txt \
  --known-issues doc/known_issues.rst --build "$build" --missing "$out/missing.txt" "$@" |
  tee "$out/summary.txt"
exit "${PIPESTATUS[0]}"
