#!/usr/bin/env bash
# =============================================================================
# limit.sh : one proof run under a time limit
# =============================================================================

# Called as LIMIT SECONDS followed by the proof command, which names its work
# folder with -d. The proof passes only if the command ends within the limit
# and the status file of the folder says PASS. A time-out, a crash, a missing
# status file or an undecided proof fails.

set -u
limit=$1
shift

folder=""
args=("$@")
for ((i = 0; i < ${#args[@]} - 1; i++)); do
  if [ "${args[$i]}" = -d ]; then
    folder=${args[$((i + 1))]}
  fi
done
if [ -z "$folder" ]; then
  echo "proof FAIL: no work folder (-d) in: $*"
  exit 1
fi
task=${args[${#args[@]} - 1]}

start=$(date +%s)
timeout --kill-after=30 "$limit" "$@"
code=$?
seconds=$(($(date +%s) - start))

status=missing
if [ -f "$folder/status" ]; then
  status=$(awk 'NR == 1 { print $1 }' "$folder/status")
fi

# Exit code 124 is the time-out of the limit itself
if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
  echo "proof $task FAIL: limit of $limit s reached ($folder)"
  exit 1
fi
if [ "$code" -ne 0 ] || [ "$status" != PASS ]; then
  echo "proof $task FAIL: status $status, exit code $code after $seconds s ($folder)"
  exit 1
fi
echo "proof $task PASS in $seconds s ($folder)"
