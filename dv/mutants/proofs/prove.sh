#!/usr/bin/env bash
# prove.sh ID   unbounded equivalence proof of a surviving mutant against the original module,
# from a common reset, with the miter of its module in this folder, by pdr or by k-induction
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
row=$(awk -F'\t' -v i="$1" '$1 == i' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no row $1" >&2; exit 2; }
file=$(cut -f3 <<<"$row")
module=$(basename "$file" .v)
miter=$root/dv/mutants/proofs/${module}_miter.sv
[ -f "$miter" ] || { echo "no miter for $module" >&2; exit 2; }
dir=${BUILD:-$root/build}/proofs/$1
[[ $dir = /* ]] || dir=$PWD/$dir
rm -rf "$dir"; mkdir -p "$dir"
sed "s/^module $module/module gold_$module/" "$root/$file" >"$dir/gold.v"
"$root/dv/scripts/mutants.sh" patch "$1" >"$dir/mutant.v" || { echo "$1 line gone" >&2; exit 2; }
sed "s/^module $module/module gate_$module/" "$dir/mutant.v" >"$dir/gate.v"
cp "$miter" "$dir/miter.sv"
others=$(ls "$root"/rtl/*/*.v | grep -vx "$root/$file" | tr '\n' ' ')

# abc pdr unless the miter names another engine, as in "// engine: smtbmc yices, depth 3" for k-induction
# on its own lemmas or "// engine: abc dprove"
engine="abc pdr"
depth=""
if head -1 "$miter" | grep -q '^// engine: '; then
  engine=$(head -1 "$miter" | sed -e 's|^// engine: ||' -e 's|,.*||')
  depth=$(head -1 "$miter" | sed -n 's|.*depth \([0-9]*\).*|depth \1|p')
fi
# sequential equivalence by abc on the miter's bad output, uninitialized flops free in each copy
if [ "$engine" = "abc dprove" ]; then
  yosys -q -l "$dir/yosys.log" -p "read_slang -I$root/rtl/include $dir/gold.v $dir/gate.v $dir/miter.sv \
    $others --top ${module}_miter; prep -top ${module}_miter; chformal -remove; flatten; async2sync; dffunmap; \
    formalff -clk2ff; techmap; opt -fast; setundef -undriven -anyseq; aigmap; write_aiger -zinit $dir/miter.aig"
  (cd "$dir" && yosys-abc -c "read_aiger miter.aig; print_stats; dprove -v") | tee "$dir/abc.log"
  grep -q '^Networks are equivalent' "$dir/abc.log"
  exit
fi

# Structural equivalence by yosys equiv on two wrappers of the module from the miter file, which may
# constrain inputs the same way in both. Nets named on a "// blacklist:" line are left unmatched, so
# only their users must agree, and every register and output must be proved equal by induction.
if [ "$engine" = "yosys equiv" ]; then
  sed -n 's|^// blacklist: ||p' "$miter" | tr ' ' '\n' >"$dir/blacklist"
  yosys -q -l "$dir/yosys.log" -p "read_slang -I$root/rtl/include $dir/gold.v $dir/gate.v $dir/miter.sv \
    $others --top ${module}_gold_wrap --top ${module}_gate_wrap; proc; opt_clean; async2sync; \
    equiv_make -blacklist $dir/blacklist ${module}_gold_wrap ${module}_gate_wrap equiv; hierarchy -top equiv; \
    equiv_simple -seq 2; equiv_induct; tee -o $dir/status.log equiv_status -assert"
  cat "$dir/status.log"
  exit
fi

# One sby task per "// task NAME: ENGINE[, depth N][, bmc]" line of the miter, which sees TASK_NAME
# defined. A task may assume only what an earlier task asserts.
if [ "$engine" = "sby tasks" ]; then
  tasks=$(sed -n 's|^// task \([a-z0-9_]*\): .*|\1|p' "$miter")
  {
    echo "[tasks]"
    echo "$tasks"
    echo "[options]"
    sed -n -e 's|^// task \([a-z0-9_]*\): .*, bmc.*|\1: mode bmc|p' -e 's|^// task \([a-z0-9_]*\): .*|\1: mode prove|p' "$miter"
    sed -n 's|^// task \([a-z0-9_]*\): .*depth \([0-9]*\).*|\1: depth \2|p' "$miter"
    echo "[engines]"
    sed -n 's|^// task \([a-z0-9_]*\): \([^,]*\).*|\1: \2|p' "$miter"
    echo "[script]"
    for task in $tasks; do
      echo "$task: read_slang -DTASK_$task -I$root/rtl/include gold.v gate.v miter.sv $others --top ${module}_miter"
    done
    echo "prep -top ${module}_miter"
    echo "async2sync"
    echo "[files]"
    printf '%s\n' "$dir/gold.v" "$dir/gate.v" "$dir/miter.sv"
  } >"$dir/proof.sby"
  cd "$dir"
  for task in $tasks; do
    sby -f proof.sby "$task"
  done
  exit
fi

cat >"$dir/proof.sby" <<SBY
[options]
mode prove
$depth

[engines]
$engine

[script]
read_slang -I$root/rtl/include gold.v gate.v miter.sv $others --top ${module}_miter
prep -top ${module}_miter
async2sync

[files]
$dir/gold.v
$dir/gate.v
$dir/miter.sv
SBY
cd "$dir" && sby -f proof.sby
