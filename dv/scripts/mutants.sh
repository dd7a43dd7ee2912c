#!/bin/bash
# make mutants: each deliberate fault of dv/mutants/mutants.tsv is applied to a copy of the
# repository under build/mutants/<id> and its test is run there: KILLED, SURVIVED or ERROR.
# Arguments: mutant ids (default all). Fails on a survivor that the table does not waive, on a
# mutant that does not build, crashes or times out, on a failed equivalence proof, and on a test
# that does not pass on the unmutated copy.
set -u
root=$(pwd)
table=dv/mutants/mutants.tsv
out=$root/build/mutants
mkdir -p "$out"
# A mutant rebuild compiles only the C++ files its change touches; the rest come from ccache.
# Small C++ files compiled one by one (no groups) and no precompiled header (rebuilt each time,
# it would miss every file): a change touches a few small files.
export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_NOHASHDIR=true CCACHE_MAXSIZE=4G
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
# C++ at -O0 (after vtest.sh's -O1): every run here is seconds long, the builds are the cost.
export VTEST_VFLAGS="--output-split 4000 --output-groups 0 -MAKEFLAGS VK_PCH_I_FAST= -MAKEFLAGS VK_PCH_I_SLOW= -CFLAGS -O0"
export VTEST_TIMEOUT=${VTEST_TIMEOUT:-600}  # wall-clock limit per run: a time-out is no kill
command -v ccache > /dev/null || { echo "mutants: ccache missing"; exit 1; }
want=" $* "
t_start=$SECONDS

copy_repo() {  # $1 destination
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv include Makefile "$1"/
}

run_test() {  # $1 copy, $2 test; prints the first line of its result
  (cd "$1" && CCACHE_BASEDIR=$1 make --no-print-directory "run_$2" >> "$1/make.log" 2>&1 < /dev/null)
  head -n1 "$1/build/$2/result" 2> /dev/null || echo "FAIL no result"
}

rows=$(grep -v '^#' "$table" | awk -F'\t' 'NF >= 8 && $1 != "id"')
sel=$(echo "$rows" | awk -F'\t' -v want="$want" 'want ~ /^ *$/ || index(want, " " $1 " ")')
[ -n "$sel" ] || { echo "mutants: no rows selected"; exit 1; }

fail=0
report=$out/report.txt
: > "$report"
# every test must pass on the unmutated copy, else it cannot show a kill; its build also fills
# the compiler cache for the mutants of that test
base=$out/base
copy_repo "$base"
base_test() {  # $1 test
  res=$(run_test "$base" "$1")
  printf 'base\t%s\t%s\t%s\n' "$1" "$res" "$(cat "$base/build/$1/time" 2> /dev/null)" > "$base/$1.row.tmp"
  mv "$base/$1.row.tmp" "$base/$1.row"
}
# MUTANT_JOBS jobs at a time (default: the cores this process may use); each build is -j 2
jobs=${MUTANT_JOBS:-$(nproc)}
pool_wait() { while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done; }
# tests named by the most rows first; each test's base runs once
base_tests=$(echo "$sel" | cut -f7 | grep -vx eqy | sort | uniq -c | sort -k1,1nr -k2 | awk '{ print $2 }')
rm -f "$base"/*.row
for t in $base_tests; do pool_wait; base_test "$t" & done

mutant() {  # one table row; writes $out/<id>.row
  local id=$1 kind=$2 file=$3 line=$4 old=$5 new=$6 test=$7 note=$8
  local dir=$out/$id hits verdict res
  copy_repo "$dir"
  hits=$(awk -v n="$line" -v s="$old" 'NR == n { c = 0; t = $0
    while ((i = index(t, s)) > 0) { c++; t = substr(t, i + length(s)) } print c }' "$file")
  if [ "$hits" != 1 ]; then
    verdict="ERROR old text found ${hits:-0} times on $file:$line"
  else
    awk -v n="$line" -v s="$old" -v r="$new" 'NR == n { i = index($0, s)
      $0 = substr($0, 1, i - 1) r substr($0, i + length(s)) } { print }' "$file" > "$dir/$file"
    if [ "$test" = eqy ]; then
      # note 'equivalent: eqy <module> [<param sets>]; <reason>': a proof instead of a test
      read -r -a eqy_args <<< "$(echo "$note" | sed 's/^equivalent: eqy //; s/;.*//')"
      if dv/scripts/mutant_eqy.sh "$id" "${eqy_args[@]}" > "$dir/eqy.txt" 2>&1; then
        verdict="EQUIVALENT (eqy ${eqy_args[*]})"
      else
        verdict="ERROR equivalence not proved"
      fi
    else
      res=$(run_test "$dir" "$test")
      case $res in
        PASS*) verdict=SURVIVED ;;
        "FAIL build"* | "FAIL no result"*) verdict="ERROR did not build" ;;
        "FAIL rc=124"*) verdict="ERROR wall-clock time-out" ;;
        "FAIL rc=12"[5-9]* | "FAIL rc=1"[3-9]?*) verdict="ERROR simulator crash ($res)" ;;
        *) verdict=KILLED ;;
      esac
    fi
  fi
  if [ "$verdict" = SURVIVED ]; then
    case $note in waived:*) verdict="SURVIVED (waived)" ;; esac
  fi
  printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$kind" "$file" "$line" "$test" "$verdict" \
    "$(cat "$dir/build/$test/time" 2> /dev/null)" > "$dir.row"
}

# proofs first (they need no base build), then the mutants in the order of their tests' base
# runs; a mutant waits for its test's base row, so it builds from a filled cache
order=$(echo "$sel" | awk -F'\t' '$7 == "eqy" { print 0 "\t" $0 }'
  rank=0
  for t in $base_tests; do
    rank=$((rank + 1))
    echo "$sel" | awk -F'\t' -v t="$t" -v r="$rank" '$7 == t { print r "\t" $0 }'
  done)
ids=()
while IFS=$'\t' read -r _ id kind file line old new test note; do
  ids+=("$id")
  rm -f "$out/$id.row"  # no verdict of an earlier run stands in for this one
  pool_wait
  {
    if [ "$test" != eqy ]; then
      while [ ! -e "$base/$test.row" ]; do sleep 2; done
    fi
    # a test that fails unmutated shows no kill: not run
    if [ "$test" = eqy ] || grep -q "	PASS" "$base/$test.row"; then
      mutant "$id" "$kind" "$file" "$line" "$old" "$new" "$test" "$note"
    else
      printf '%s\t%s\t%s:%s\t%s\tERROR base test failed\n' "$id" "$kind" "$file" "$line" \
        "$test" > "$out/$id.row"
    fi
  } < /dev/null &
done <<< "$(echo "$order" | sort -s -t$'\t' -k1,1n)"
wait
for t in $base_tests; do
  cat "$base/$t.row" 2> /dev/null | tee -a "$report" || printf 'base\t%s\tFAIL no row\n' "$t" | tee -a "$report"
  grep -q "	PASS" "$base/$t.row" 2> /dev/null || fail=1
done
for id in "${ids[@]}"; do
  row=$(cat "$out/$id.row" 2> /dev/null || printf '%s\t-\t-\t-\tERROR no verdict' "$id")
  echo "$row" | tee -a "$report"
  verdict=$(echo "$row" | cut -f5)
  case $verdict in SURVIVED | ERROR*) fail=1 ;; esac
done

n() { grep -v '^base' "$report" | cut -f5 | grep -c "^$1"; }
echo "mutants: $(n KILLED) killed, $(n EQUIVALENT) equivalent, $(n 'SURVIVED (waived)') waived," \
  "$(n 'SURVIVED$') survived, $(n ERROR) errors; $((SECONDS - t_start)) s" | tee -a "$report"
exit $fail
