#!/usr/bin/env bash
# mutants.sh draw UNIT COUNT SEED [KIND]   add COUNT rows for UNIT, half of them on control lines
# mutants.sh run all|ci|"ID ..."          apply each row to a copy of the tree and run its test
# mutants.sh scan ID                      top-level tests against one row up to the first that kills it
# mutants.sh patch ID                     print the mutated file of one row
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
cores=$(nproc)
copies=${MUTANT_JOBS:-$(( cores > 3 ? cores / 2 : 1 ))}
build_jobs=${MUTANT_BUILD_JOBS:-2}
run_limit=${MUTANT_TIMEOUT:-900}

# fault operators, tried in this order on a drawn line
ops=('==@!=' '!=@==' '&&@||' '||@&&' ' < @ <= ' ' > @ >= ' ' + @ - ' ' - @ + ' \
  "1'b1@1'b0" "1'b0@1'b1" '>>>@>>' '~@' '!@')

control_re='if *\(|case|state|_vld|valid|ready|busy|cnt|count|ptr|addr|first|last|sor|eor|wr_en|rd_en'

# a test failure counts as a kill only with one of these in a test log
kill_re='^SUMMARY FAIL|^ERROR |Assertion failed|test-itr FAILED'

unit_test() {
  case $1 in
    det) echo test-det ;;
    itr) echo test-itr ;;
    nnp) echo test-nnp ;;
    *) echo test-top ;;
  esac
}

draw() {
  local unit=$1 count=$2 seed=$3 only=${4:-} kind want line file text op old new id
  id=$(sed -n -e 's/^M\([0-9]*\)\t.*/\1/p' -e 's/^# left: M\([0-9]*\)\t.*/\1/p' "$table" | sort -n | tail -1)
  for kind in control data; do
    [ "$kind" = control ] && want=$(( (count + 1) / 2 )) || want=$(( count / 2 ))
    [ -z "$only" ] || { [ "$kind" = "$only" ] && want=$count || want=0; }
    while IFS= read -r line; do
      [ "$want" -gt 0 ] || break
      file=${line%%:*}; rest=${line#*:}; lno=${rest%%:*}; text=${rest#*:}
      # a line already in the table is not drawn twice
      awk -F'\t' -v f="$file" -v t="$(sed 's/^[[:space:]]*//' <<<"$text")" '$3 == f && $9 == t {found = 1} END {exit !found}' \
        "$table" && continue
      for op in "${ops[@]}"; do
        old=${op%%@*}; new=${op#*@}
        if [[ "$text" == *"$old"* ]]; then
          id=$((id + 1))
          printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$id" "$unit" "$file" "$lno" "$kind" \
            "$old" "$new" "$(unit_test "$unit")" "$(sed 's/^[[:space:]]*//' <<<"$text")" >>"$table"
          want=$((want - 1))
          break
        fi
      done
    done < <(cd "$root" && grep -nE '(<=|=|assign)' rtl/"$unit"/*.v | grep -vE '^\S+:[0-9]+:\s*(//|input|output|localparam|parameter|wire \[|reg )' |
      if [ "$kind" = control ]; then grep -E "$control_re"; else grep -vE "$control_re"; fi |
      shuf --random-source=<(yes "$seed"))
  done
}

# one row as shell variables; cut keeps empty fields, which read with a tab separator would merge
load_row() {
  row=$(awk -F'\t' -v i="$1" '$1 == i' "$table")
  [ -n "$row" ] || { echo "no row $1" >&2; return 2; }
  id=$(cut -f1 <<<"$row"); unit=$(cut -f2 <<<"$row"); file=$(cut -f3 <<<"$row")
  lno=$(cut -f4 <<<"$row"); old=$(cut -f6 <<<"$row"); new=$(cut -f7 <<<"$row")
  test=$(cut -f8 <<<"$row"); text=$(cut -f9 <<<"$row")
}

# the drawn line by its text, at its drawn number or, when other edits moved it, at the only line
# holding the same text
locate() {
  local tree=$1 found
  if [ "$(sed -n "${lno}p" "$tree/$file" | sed 's/^[[:space:]]*//')" = "$text" ]; then
    echo "$lno"
    return 0
  fi
  found=$(awk -v t="$text" '{ s = $0; sub(/^[[:space:]]+/, "", s) } s == t { print NR }' "$tree/$file")
  [ -n "$found" ] && [ "$(wc -l <<<"$found")" -eq 1 ] || return 1
  echo "$found"
}

# mutated copy of the row's file on stdout
patch_file() {
  local tree=$1 at line
  at=$(locate "$tree") || return 1
  line=$(sed -n "${at}p" "$tree/$file")
  line=${line/"$old"/"$new"}
  awk -v n="$at" -v l="$line" 'NR == n {print l; next} {print}' "$tree/$file"
}

# copy of the tree with the row applied, and a verilator that skips c++ optimization because the
# copies are built once and run for seconds
prepare() {
  local dir=$1
  rm -rf "$dir"; mkdir -p "$dir/build"
  (cd "$root" && cp -r Makefile rtl dv sw "$dir"/)
  patch_file "$dir" >"$dir/$file.new" || { rm -f "$dir/$file.new"; return 1; }
  mv "$dir/$file.new" "$dir/$file"
  cat >"$dir/build/verilator" <<EOF
#!/usr/bin/env bash
exec ${VERILATOR:-verilator} "\$@" -CFLAGS -O0 --build-jobs $build_jobs \\
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
EOF
  chmod +x "$dir/build/verilator"
}

# a top-level test listed as a known failure, which fails on the product too
known_top_failure() {
  grep -qx "top $1" <(sed -e 's/[[:space:]]*#.*$//' -e 's/[[:space:]][a-z0-9_]*=[0-9/]*$//' "$root/dv/tests/known_failures.txt")
}

bench_of() {
  case $1 in
    test-top*) echo build/top/obj/Vals_top_tb ;;
    test-det) echo build/det/obj/Vals_det_tb ;;
    test-itr) echo build/itr/obj/Vals_itr_tb ;;
    test-nnp) echo build/nnp/obj/Vals_nnp_tb ;;
    *) return 1 ;;
  esac
}

build_copy() {
  local dir=$1 bench=$2
  timeout "$run_limit" make -C "$dir" BUILD=build VERILATOR="$dir/build/verilator" "$bench" \
    >"$dir/build.log" 2>&1
}

# one test of the copy, as killed, survived or error
test_copy() {
  local dir=$1 target=$2 log=$3 status=0
  touch "$dir/build/test.start"
  case $target in
    test-top:*) timeout "$run_limit" make -C "$dir" BUILD=build VERILATOR="$dir/build/verilator" test-top-one \
      TEST="${target#test-top:}" >"$log" 2>&1 || status=$? ;;
    *) timeout "$run_limit" make -C "$dir" BUILD=build VERILATOR="$dir/build/verilator" "$target" \
      >"$log" 2>&1 || status=$? ;;
  esac
  if [ $status -eq 0 ]; then
    echo survived
  elif [ $status -ne 124 ] &&
    grep -qE "$kill_re" "$log" $(find "$dir/build" -name '*.log' -newer "$dir/build/test.start"); then
    echo killed
  else
    echo error
  fi
}

run_one() {
  local dir=$build/mutants/$1 bench start outcome at
  load_row "$1"
  start=$(date +%s)
  if ! at=$(locate "$root"); then echo "$id gone"; return 0; fi
  [ "$at" = "$lno" ] || echo "$id moved from line $lno to $at"
  prepare "$dir"
  bench=$(bench_of "$test") || { echo "$id has an unknown test $test"; return 0; }
  # a test that fails on the product proves nothing about the fault
  if [[ $test == test-top:* ]] && known_top_failure "${test#test-top:}"; then
    echo "$id names ${test#test-top:}, a known failure, which proves nothing about the fault"
    return 0
  fi
  if ! build_copy "$dir" "$bench"; then
    echo "$id build-error: $(grep -m1 -E '%Error|%Warning|error:' "$dir/build.log" || echo 'see build.log')"
    return 0
  fi
  outcome=$(test_copy "$dir" "$test" "$dir/run.log")
  echo "$id $outcome by $test in $(( $(date +%s) - start ))s"
}

run() {
  local sel=$1 fail=0 units ids=() id unit test
  mkdir -p "$build/mutants"
  units=$(cat "$root/dv/mutants/ci_units" 2>/dev/null || true)
  while IFS=$'\t' read -r id unit _ _ _ _ _ _; do
    case $id in M*) ;; *) continue ;; esac
    test=$(awk -F'\t' -v i="$id" '$1 == i {print $8}' "$table")
    [ -n "$test" ] || { echo "$id has no test" >&2; fail=1; continue; }
    case $sel in
      all) ;;
      ci) grep -qx "$unit" <<<"$units" || continue ;;
      *) [[ " $sel " == *" $id "* ]] || continue ;;
    esac

    # a few copies at a time, each with its own build folder
    while [ "$(jobs -rp | wc -l)" -ge "$copies" ]; do wait -n || true; done
    run_one "$id" >"$build/mutants/$id.result" 2>&1 &
    ids+=("$id")
  done <"$table"
  wait
  [ ${#ids[@]} -gt 0 ] || { echo "no row selected by $sel" >&2; return 1; }

  for id in "${ids[@]}"; do
    cat "$build/mutants/$id.result"
    grep -q "^$id killed" "$build/mutants/$id.result" && continue
    if cut -f1 "$root/dv/mutants/equivalent.tsv" | grep -qx "$id"; then
      echo "$id proved equivalent: $(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$root/dv/mutants/equivalent.tsv")"
    elif cut -f1 "$root/dv/mutants/waivers.tsv" | grep -qx "$id"; then
      echo "$id waived: $(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$root/dv/mutants/waivers.tsv")"
    elif cut -f1 "$root/dv/mutants/open.tsv" | grep -qx "$id"; then
      echo "$id KNOWN SURVIVOR: $(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$root/dv/mutants/open.tsv")"
    else
      fail=1
    fi
  done
  echo "mutants: ${#ids[@]} rows run, $(cd "$build/mutants" && cat "${ids[@]/%/.result}" | grep -c ' killed by ') killed"
  return $fail
}

# top-level tests from the smallest cycle budget up, to the first that kills the row
scan() {
  local dir=$build/mutants/scan-$1 name seed budget rest outcome
  load_row "$1"
  locate "$root" >/dev/null || { echo "$id gone"; return 1; }
  prepare "$dir"
  build_copy "$dir" build/top/obj/Vals_top_tb || { echo "$id build-error"; return 1; }
  while read -r name seed budget rest; do
    known_top_failure "$name" && continue
    outcome=$(test_copy "$dir" "test-top:$name" "$dir/$name.out")
    echo "$id $name $outcome $(grep -ho 'time=[0-9]*s' "$dir/$name.out")"
    [ "$outcome" != killed ] || break
  done < <(grep -vE '^[[:space:]]*(#|$)' "$root/dv/tests/top_tests.txt" | sort -s -n -k3)
}

case ${1:-} in
  draw) draw "$2" "$3" "$4" "${5:-}" ;;
  run) run "${2:-all}" ;;
  scan) scan "$2" ;;
  patch) load_row "$2" && patch_file "$root" ;;
  *) echo "usage: $0 draw UNIT COUNT SEED [control|data] | run all|ci|ID | scan ID | patch ID" >&2; exit 2 ;;
esac
