#!/usr/bin/env bash
# mutants.sh draw UNIT COUNT SEED   add COUNT rows for UNIT, half of them on control lines
# mutants.sh run all|ci|ID          apply each row to a copy of the tree and run its test
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build

# fault operators, tried in this order on a drawn line
ops=('==@!=' '!=@==' '&&@||' '||@&&' ' < @ <= ' ' > @ >= ' ' + @ - ' ' - @ + ' \
  "1'b1@1'b0" "1'b0@1'b1" '>>>@>>' '~@' '!@')

control_re='if *\(|case|state|_vld|valid|ready|busy|cnt|count|ptr|addr|first|last|sor|eor|wr_en|rd_en'

unit_test() {
  case $1 in
    det) echo test-det ;;
    itr) echo test-itr ;;
    *) echo test-top ;;
  esac
}

draw() {
  local unit=$1 count=$2 seed=$3 kind want line file text op old new n=0 id
  id=$(grep -c '^M' "$table" || true)
  for kind in control data; do
    [ "$kind" = control ] && want=$(( (count + 1) / 2 )) || want=$(( count / 2 ))
    while IFS= read -r line; do
      [ "$want" -gt 0 ] || break
      file=${line%%:*}; rest=${line#*:}; lno=${rest%%:*}; text=${rest#*:}
      for op in "${ops[@]}"; do
        old=${op%%@*}; new=${op#*@}
        if [[ "$text" == *"$old"* ]]; then
          id=$((id + 1))
          printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$id" "$unit" "$file" "$lno" "$kind" \
            "$old" "$new" "$(unit_test "$unit")" >>"$table"
          want=$((want - 1))
          break
        fi
      done
    done < <(cd "$root" && grep -nE '(<=|=|assign)' rtl/"$unit"/*.v | grep -vE '^\S+:[0-9]+:\s*(//|input|output|localparam|parameter|wire \[|reg )' |
      if [ "$kind" = control ]; then grep -E "$control_re"; else grep -vE "$control_re"; fi |
      shuf --random-source=<(yes "$seed"))
  done
}

run_one() {
  local id=$1 unit=$2 file=$3 lno=$4 old=$5 new=$6 test=$7 dir line
  dir=$build/mutants/$id
  rm -rf "$dir"; mkdir -p "$dir"
  (cd "$root" && cp -r Makefile rtl dv sw "$dir"/)
  line=$(sed -n "${lno}p" "$dir/$file")
  if [[ "$line" != *"$old"* ]]; then echo "$id gone"; return 0; fi
  line=${line/"$old"/"$new"}
  awk -v n="$lno" -v l="$line" 'NR == n {print l; next} {print}' "$dir/$file" >"$dir/$file.new"
  mv "$dir/$file.new" "$dir/$file"
  if make -C "$dir" BUILD=build "$test" >"$dir/run.log" 2>&1; then
    echo "$id survived"
    return 1
  fi
  if grep -qE 'syntax error|Error-PINNOTFOUND|%Error: .*\.v:' "$dir/run.log" && ! grep -q 'FAIL\|Assertion failed\|watchdog' "$dir/run.log"; then
    echo "$id build-error"
    return 1
  fi
  echo "$id killed"
}

run() {
  local sel=$1 fail=0 units row id unit file lno old new test ids=()
  mkdir -p "$build/mutants"
  units=$(cat "$root/dv/mutants/ci_units" 2>/dev/null || true)
  while IFS= read -r row; do
    # cut keeps empty fields, which read with a tab separator would merge
    id=$(cut -f1 <<<"$row"); unit=$(cut -f2 <<<"$row"); file=$(cut -f3 <<<"$row")
    lno=$(cut -f4 <<<"$row"); old=$(cut -f6 <<<"$row"); new=$(cut -f7 <<<"$row"); test=$(cut -f8 <<<"$row")
    case $id in id | '#'*) continue ;; esac
    [ -n "$test" ] || { echo "$id has no test" >&2; fail=1; continue; }
    case $sel in
      all) ;;
      ci) grep -qx "$unit" <<<"$units" || continue ;;
      *) [ "$sel" = "$id" ] || continue ;;
    esac
    # a few copies at a time, each with its own build folder
    while [ "$(jobs -rp | wc -l)" -ge "${MUTANT_JOBS:-3}" ]; do wait -n || true; done
    run_one "$id" "$unit" "$file" "$lno" "$old" "$new" "$test" >"$build/mutants/$id.result" 2>&1 &
    ids+=("$id")
  done <"$table"
  wait
  for id in "${ids[@]}"; do
    cat "$build/mutants/$id.result"
    grep -qx "$id killed" "$build/mutants/$id.result" && continue
    if cut -f1 "$root/dv/mutants/equivalent.tsv" | grep -qx "$id"; then
      echo "$id proved equivalent: $(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$root/dv/mutants/equivalent.tsv")"
    elif cut -f1 "$root/dv/mutants/waivers.tsv" | grep -qx "$id"; then
      echo "$id waived: $(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$root/dv/mutants/waivers.tsv")"
    else
      fail=1
    fi
  done
  echo "mutants: ${#ids[@]} run, see above"
  return $fail
}

case ${1:-} in
  draw) draw "$2" "$3" "$4" ;;
  run) run "${2:-all}" ;;
  *) echo "usage: $0 draw UNIT COUNT SEED | run all|ci|ID" >&2; exit 2 ;;
esac
