#!/usr/bin/env bash
# run_check.sh LOG CMD...   runs a test command; a failure passes only if every FAIL line it printed is
# listed in dv/tests/known_failures.txt, and a run that fails without a FAIL line fails
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
known=$root/dv/tests/known_failures.txt
log=$1
shift
mkdir -p "$(dirname "$log")"
"$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
[ "$status" -eq 0 ] && exit 0
mapfile -t fails < <(sed -n 's/^FAIL //p' "$log")
if [ ${#fails[@]} -eq 0 ]; then
  echo "run_check: exit status $status without a FAIL line" >&2
  exit 1
fi
unknown=0
for f in "${fails[@]}"; do
  if grep -qxF -- "$f" <(sed -e 's/[[:space:]]*#.*$//' -e '/^$/d' "$known"); then
    echo "KNOWN FAIL $f"
  else
    echo "NEW FAIL $f"
    unknown=1
  fi
done
exit $unknown
