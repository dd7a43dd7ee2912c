#!/bin/bash
# Build one Verilator test bench and run it, then decode every pcap it wrote with tshark against
# its manifest; writes build/<name>/result (PASS/FAIL + MEASURED lines) and build/<name>/time.
# usage: vtest.sh <name> <top> <verilator sources and flags...> [-- <run plusargs...>]
# COVERAGE=1 builds with line and user (cover property) coverage and writes build/<name>/coverage.dat.
set -u
name=$1; top=$2; shift 2
vargs=(); pargs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do vargs+=("$1"); shift; done
[ $# -gt 0 ] && shift
pargs=("$@")
optargs=(-CFLAGS -O1); covargs=(); covrun=()
if [ "${COVERAGE:-0}" = 1 ]; then
  covargs=(--coverage-line --coverage-user dv/coverage.vlt)
  # -O0 for the run-once code: the coverage points' registration is one very large function.
  # Link-time optimization: every assertion asks the runtime whether it is on, a call into
  # verilated.cpp (16 % of a run at -O1) that only LTO inlines. VTEST_LTO=0 (the unit benches,
  # whose runs are short): no LTO, so the runtime's objects can come from ccache.
  optargs=(-MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0)
  [ "${VTEST_LTO:-1}" = 0 ] || optargs+=(-CFLAGS -flto=2 -LDFLAGS -flto=2)
  covrun=(+verilator+coverage+file+build/$name/coverage.dat)
fi
out=build/$name
obj=${VTEST_OBJ:-$out/obj}   # tests with identical sources share one build through VTEST_OBJ
rm -rf "$out/result" "$out/coverage.dat"; mkdir -p "$out" "$obj"
t_start=$SECONDS
exec 9>"$obj/.build.lock"
flock 9  # one build at a time per object directory; the others wait and reuse it
stamp="$top ${optargs[*]} ${covargs[*]} ${vargs[*]}"
bin="$obj/V$top"
if [ -x "$bin" ] && [ "$(cat "$obj/stamp" 2>/dev/null)" = "$stamp" ] &&
   [ -z "$(find rtl dv include -newer "$bin" -type f -not -path 'dv/tests/*' -not -name '*.py' -not -name '*.pyc' -not -name '*.mk' -not -name '*.rst' 2>/dev/null | head -n1)" ]; then
  echo "reusing $bin" > "$out/build.log"
elif ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
     -O2 -j 2 "${optargs[@]}" --top-module "$top" -Mdir "$obj" ${VTEST_VFLAGS:-} "${covargs[@]}" "${vargs[@]}" \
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
for p in "$out"/*.pcap; do [ -e "$p" ] && rm -f "$p" "${p%.pcap}.txt"; done  # no stale capture is checked
echo "random initial state: +verilator+rand+reset+2 +verilator+seed+$rseed" > "$out/run.log"
/usr/bin/time -f "run cpu %U s user, %S s sys, %M kB" -o "$out/time.cpu" \
  timeout "${VTEST_TIMEOUT:-1800}" "$bin" +verilator+rand+reset+2 +verilator+seed+$rseed "${covrun[@]}" "${pargs[@]}" >> "$out/run.log" 2>&1
rc=$?
t_ran=$SECONDS
# every capture the run wrote is decoded by tshark, one call per file; no tshark is a failure
pcap_rc=0
if compgen -G "$out/*.pcap" > /dev/null; then
  if ! command -v tshark > /dev/null; then
    echo "pcap check: tshark not found" >> "$out/run.log"; pcap_rc=1
  else
    python3 "$(dirname "$0")/../tb/km_pcap_check.py" "$out" ${VTEST_PCAP_ARGS:-} >> "$out/run.log" 2>&1 ||
      pcap_rc=1
  fi
fi
echo "build $((t_built - t_start)) s, run $((t_ran - t_built)) s wall, pcap check $((SECONDS - t_ran)) s;" \
  "$(cat "$out/time.cpu" 2>/dev/null | tail -n1)" > "$out/time"
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$out/run.log" && ! grep -Eq "%Error|Assertion failed|TEST FAILED" "$out/run.log"; then
  if [ $pcap_rc -eq 0 ]; then echo PASS > "$out/result"; else echo "FAIL pcap decode" > "$out/result"; tail -n 20 "$out/run.log"; fi
else
  echo "FAIL rc=$rc" > "$out/result"; tail -n 30 "$out/run.log"
fi
grep '^MEASURED' "$out/run.log" >> "$out/result"
head -n1 "$out/result" | grep -q PASS
