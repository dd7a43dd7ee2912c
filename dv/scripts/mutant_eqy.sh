#!/bin/bash
# Equivalence proof of one mutant with eqy: the unmutated module against the mutated copy in
# build/mutants/<id>, bench configuration. Arguments: <id> <module> [<param>=<value>[,...] ...]
# [nomatch=<net>]: one proof per parameter set (none: the defaults), the named internal nets not
# matched between the two (their unused bits differ); passes only if every proof passes.
set -u
id=$1; module=$2; shift 2
sets=()
nomatch=()
for a in "$@"; do
  case $a in
    nomatch=*) nomatch+=("${a#nomatch=}") ;;
    *) sets+=("$a") ;;
  esac
done
[ ${#sets[@]} -gt 0 ] || sets=("")
root=$(pwd)
copy=$root/build/mutants/$id
[ -d "$copy/rtl" ] || { echo "eqy $id: no mutant copy $copy"; exit 1; }
command -v eqy > /dev/null || { echo "eqy $id: eqy missing"; exit 1; }
diff -rq "$root/rtl" "$copy/rtl" > /dev/null && { echo "eqy $id: the copy is not mutated"; exit 1; }

files() {  # $1 tree, $2 file list: absolute paths of the sources, nested lists expanded
  local l
  while read -r l; do
    case $l in
      "" | "#"* | "//"*) ;;
      "-f "*) files "$1" "${l#-f }" ;;
      *) echo "$1/$l" ;;
    esac
  done < "$1/$2"
}

rc=0
for k in "${!sets[@]}"; do
  gopts=""
  for p in $(echo "${sets[$k]}" | tr ',' ' '); do gopts+=" -G $p"; done
  work=$root/build/mutants/eqy_${id}_$k
  rm -rf "$work"
  mkdir -p "$work"
  {
    for side in gold gate; do
      tree=$root
      [ $side = gate ] && tree=$copy
      echo "[$side]"
      echo "read_slang --top $module$gopts $(files "$tree" rtl/km_bench.f | tr '\n' ' ')"
      echo "prep -top $module"
      echo "memory_map"
      echo "opt_clean -purge"  # nets that reach no output or state are not compared
    done
    if [ ${#nomatch[@]} -gt 0 ]; then
      echo "[match $module]"
      for n in "${nomatch[@]}"; do echo "gold-nomatch $n"; echo "gate-nomatch $n"; done
    fi
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 8"
  } > "$work/$id.eqy"
  if (cd "$work" && eqy -j 2 -f -d run "$id.eqy" > eqy.log 2>&1) &&
     grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "eqy $id ($module${sets[$k]:+ ${sets[$k]}}): PASS, equivalent"
  else
    echo "eqy $id ($module${sets[$k]:+ ${sets[$k]}}): not proved, see $work/eqy.log"
    tail -n 5 "$work/eqy.log"
    rc=1
  fi
done
exit $rc
