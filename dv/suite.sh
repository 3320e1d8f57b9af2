#!/usr/bin/env bash
# =============================================================================
# suite.sh : run make targets side by side and summarize
# =============================================================================
# Usage: suite.sh LOGDIR PARALLEL TARGET... ; a target listed in
# dv/known_failures.txt that fails is reported as KNOWN-FAIL and does not
# fail the suite, while a known failure that passes is reported as such.

set -u
logdir=$1
parallel=$2
shift 2
mkdir -p "$logdir"

run_one() {
  local target=$1 logdir=$2
  if make --no-print-directory "$target" > "$logdir/$target.log" 2>&1; then
    echo pass > "$logdir/$target.result"
  else
    echo fail > "$logdir/$target.result"
  fi
}
export -f run_one

rm -f "$logdir"/*.result
printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one "$1" "$2"' _ {} "$logdir"

pass=0
fail=0
known=0
for target in "$@"; do
  result=$(cat "$logdir/$target.result" 2>/dev/null || echo missing)
  reason=$(grep -E "^$target[[:space:]]" dv/known_failures.txt 2>/dev/null | cut -f2-)
  inner=$(grep -c "^KNOWN-FAIL" "$logdir/$target.log" 2>/dev/null)
  known=$((known + ${inner:-0}))
  if [ "$result" = pass ]; then
    pass=$((pass + 1))
    if [ -n "$reason" ]; then
      echo "PASS $target (listed as a known failure: $reason)"
    else
      echo "PASS $target"
    fi
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN-FAIL $target: $reason"
  else
    fail=$((fail + 1))
    echo "FAIL $target (log $logdir/$target.log)"
    tail -n 25 "$logdir/$target.log" | sed 's/^/    /'
  fi
done

echo "$known known failures, listed in the README"
echo "suite: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
