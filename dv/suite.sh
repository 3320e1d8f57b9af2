#!/usr/bin/env bash
# =============================================================================
# suite.sh : run make targets side by side and summarize
# =============================================================================
# Usage: suite.sh LOGDIR PARALLEL TARGET... [-- TARGET...]. Targets after
# "--" start once all before it have ended. A target listed in
# dv/known_failures.txt that fails is reported as KNOWN-FAIL and does not
# fail the suite, while a known failure that passes is reported as such.

set -u
logdir=$1
parallel=$2
shift 2
mkdir -p "$logdir"

# A missing time command is a failed target, never an untimed pass
run_one() {
  local target=$1 logdir=$2
  if /usr/bin/time -o "$logdir/$target.time" -f "%e %U %S %M" \
      make --no-print-directory "$target" > "$logdir/$target.log" 2>&1; then
    echo pass > "$logdir/$target.result"
  else
    echo fail > "$logdir/$target.result"
  fi
}
export -f run_one

rm -f "$logdir"/*.result "$logdir"/*.time "$logdir"/*.log

# Groups in order, the targets of one group side by side
targets=()
group=()
for arg in "$@" --; do
  if [ "$arg" = -- ]; then
    [ ${#group[@]} -eq 0 ] || printf '%s\n' "${group[@]}" |
      xargs -P "$parallel" -I{} bash -c 'run_one "$1" "$2"' _ {} "$logdir"
    group=()
  else
    group+=("$arg")
    targets+=("$arg")
  fi
done

# Wall and CPU minutes and peak memory of one target
usage() {
  tail -n 1 "$logdir/$1.time" 2>/dev/null | awk 'NF == 4 {
    printf "%6.1f min wall %7.1f min CPU %6d MB", $1 / 60, ($2 + $3) / 60, $4 / 1024 }'
}

pass=0
fail=0
known=0
for target in "${targets[@]}"; do
  result=$(cat "$logdir/$target.result" 2>/dev/null || echo missing)
  reason=$(grep -E "^$target[[:space:]]" dv/known_failures.txt 2>/dev/null | cut -f2-)
  inner=$(grep -c "^KNOWN-FAIL" "$logdir/$target.log" 2>/dev/null)
  known=$((known + ${inner:-0}))
  printf '%-28s %s\n' "$target" "$(usage "$target")" >> "$logdir/times.txt.new"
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
mv "$logdir/times.txt.new" "$logdir/times.txt"

echo "time per target (wall, CPU of all its processes, peak memory of one process):"
sed 's/^/    /' "$logdir/times.txt"
echo "$known known failures, listed in the README"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
