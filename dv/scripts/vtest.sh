#!/bin/bash
# Build one Verilator test bench and run it; writes build/<name>/result (PASS/FAIL + MEASURED lines).
# usage: vtest.sh <name> <top> <verilator sources and flags...> [-- <run plusargs...>]
set -u
name=$1; top=$2; shift 2
vargs=(); pargs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do vargs+=("$1"); shift; done
[ $# -gt 0 ] && shift
pargs=("$@")
out=build/$name
obj=${VTEST_OBJ:-$out/obj}   # tests with identical sources share one build through VTEST_OBJ
rm -rf "$out/result"; mkdir -p "$out" "$obj"
t_start=$SECONDS
exec 9>"$obj/.build.lock"
flock 9  # one build at a time per object directory; the others wait and reuse it
stamp="$top ${vargs[*]}"
bin="$obj/V$top"
if [ -x "$bin" ] && [ "$(cat "$obj/stamp" 2>/dev/null)" = "$stamp" ] &&
   [ -z "$(find rtl dv include -newer "$bin" -type f -not -path 'dv/tests/*' -not -name '*.py' -not -name '*.pyc' -not -name '*.mk' -not -name '*.rst' 2>/dev/null | head -n1)" ]; then
  echo "reusing $bin" > "$out/build.log"
elif ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
     -O2 -j 2 -CFLAGS "-O1" --top-module "$top" -Mdir "$obj" ${VTEST_VFLAGS:-} "${vargs[@]}" \
     -o "V$top" > "$out/build.log" 2>&1; then
  echo "FAIL build" > "$out/result"; rm -f "$obj/stamp"; tail -n 30 "$out/build.log"; exit 1
else
  echo "$stamp" > "$obj/stamp"
fi
flock -u 9
t_built=$SECONDS
# random initial state seeded from the test's +seed (else from its name), so a failure replays
rseed=$(printf '%s\n' "${pargs[@]}" | sed -n 's/^+seed=\([0-9]*\)$/\1/p' | tail -n1)
[ -n "$rseed" ] || rseed=$(( $(printf '%s' "$name" | cksum | cut -d' ' -f1) % 1000000 ))
[ "$rseed" -gt 0 ] 2>/dev/null || rseed=1
echo "random initial state: +verilator+rand+reset+2 +verilator+seed+$rseed" > "$out/run.log"
/usr/bin/time -f "run cpu %U s user, %S s sys, %M kB" -o "$out/time.cpu" \
  timeout "${VTEST_TIMEOUT:-1800}" "$bin" +verilator+rand+reset+2 +verilator+seed+$rseed "${pargs[@]}" >> "$out/run.log" 2>&1
rc=$?
echo "build $((t_built - t_start)) s, run $((SECONDS - t_built)) s wall; $(cat "$out/time.cpu" 2>/dev/null | tail -n1)" > "$out/time"
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$out/run.log" && ! grep -Eq "%Error|Assertion failed|TEST FAILED" "$out/run.log"; then
  echo PASS > "$out/result"
else
  echo "FAIL rc=$rc" > "$out/result"; tail -n 30 "$out/run.log"
fi
grep '^MEASURED' "$out/run.log" >> "$out/result"
head -n1 "$out/result" | grep -q PASS
