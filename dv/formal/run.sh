#!/usr/bin/env bash
# run.sh [NAME ...]   every proof of this folder, or the named ones, two at a time; fails on a proof
# that fails or does not finish, except a known failure that ends in a counterexample. The harnesses
# under open/ have no proof yet and run only by name (open/als_det_buffer).
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
work=$build/formal
limit=${FORMAL_TIMEOUT:-1200}
mkdir -p "$work"
for tool in sby yosys yosys-abc; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done

# output buffer of four beats for als_out_stream, the rest of the header as shipped
inc=$work/inc
mkdir -p "$inc"
sed 's/^localparam integer ALS_OUT_BUF_DEPTH = .*;/localparam integer ALS_OUT_BUF_DEPTH = 4;/' \
  "$root/rtl/include/als_defs.vh" >"$inc/als_defs.vh"
grep -q '^localparam integer ALS_OUT_BUF_DEPTH = 4;' "$inc/als_defs.vh" || { echo "formal: no ALS_OUT_BUF_DEPTH"; exit 1; }

# the same with a 5-bit time count for the due proof
short=$work/inc_short
mkdir -p "$short"
sed 's/^localparam integer ALS_STAMP_W = .*;/localparam integer ALS_STAMP_W = 5;/' "$inc/als_defs.vh" >"$short/als_defs.vh"
grep -q '^localparam integer ALS_STAMP_W = 5;' "$short/als_defs.vh" || { echo "formal: no ALS_STAMP_W"; exit 1; }

names=("$@")
[ ${#names[@]} -gt 0 ] || names=($(cd "$root/dv/formal" && ls *.sby | sed 's/\.sby$//'))

known() {
  grep -qx "formal $1" <(sed -e 's/[[:space:]]*#.*$//' "$root/dv/tests/known_failures.txt")
}

jobs_max=${FORMAL_JOBS:-2}

# one proof, its result line in NAME.result
prove() {
  local name=$1 src=$root/dv/formal/$1.sby engine mode depth scope start status took result
  mkdir -p "$(dirname "$work/$name")"
  sed -e "s|@ROOT@|$root|g" -e "s|@INC@|$inc|g" -e "s|@INC_SHORT@|$short|g" "$src" >"$work/$name.sby"
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$src")
  mode=$(sed -n 's/^mode //p' "$src")
  depth=$(sed -n 's/^depth //p' "$src")
  if [ "$mode" = prove ]; then scope="unbounded"; else scope="bounded, depth ${depth:-20}"; fi
  start=$(date +%s)
  timeout "$limit" sby -f -d "$work/$name" "$work/$name.sby" >"$work/$name.log" 2>&1
  status=$?
  took=$(( $(date +%s) - start ))
  if [ $status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$work/$name.log"; then
    result=PASS
  elif [ $status -eq 124 ]; then
    result="FAIL (not finished in ${limit}s)"
  else
    result="FAIL ($(grep -m1 -oE 'failed assertion .* step [0-9]+|DONE \(.*\)' "$work/$name.log" || echo 'no result, see log'))"
  fi
  echo "$result $name: $engine, $mode, $scope, ${took}s, log=$work/$name.log" >"$work/$name.result"
}

start_all=$(date +%s)
for name in "${names[@]}"; do
  rm -f "$work/$name.result"
  [ -f "$root/dv/formal/$name.sby" ] || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do wait -n || true; done
  prove "$name" &
done
wait

fail=0
passed=0
known_num=0
for name in "${names[@]}"; do
  if [ ! -f "$work/$name.result" ]; then
    echo "FAIL $name: no proof or no result"
    fail=1
    continue
  fi
  cat "$work/$name.result"
  if grep -q '^PASS ' "$work/$name.result"; then
    passed=$((passed + 1))
  elif known "$name" && grep -q '^FAIL (failed assertion' "$work/$name.result"; then
    echo "KNOWN FAIL formal $name"
    known_num=$((known_num + 1))
  else
    fail=1
  fi
done
echo "formal: $passed of ${#names[@]} proved, $known_num known failures, $(( $(date +%s) - start_all ))s"
exit $fail
