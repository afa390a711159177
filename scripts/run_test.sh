#!/usr/bin/env bash
# Run one test seed
set -euo pipefail

if [[ $# -lt 6 || $5 != -- ]]; then
  echo "usage: $0 RUN TOP LOG TIMEOUT_S -- COMMAND..." >&2
  exit 2
fi
run=$1
top=$2
log=$3
timeout_s=$4
shift 5
test_name=${run%.*}
result=${log%.log}.result

mkdir -p "$(dirname "$log")"
rm -f "$log" "$result"

# Run with a wall-clock limit
start=$SECONDS
status=0
timeout --kill-after=10 "$timeout_s" "$@" >"$log" 2>&1 </dev/null || status=$?
elapsed=$((SECONDS - start))

# Take the last verdict line
# A testbench prints its own top or the registered test name after PASS.
verdict=$(grep -E '^(PASS|FAIL)( |$)' "$log" | tail -n 1 || true)

if [[ $status -eq 124 || $status -eq 137 ]]; then
  outcome="TIMEOUT after ${timeout_s} s"
elif [[ $status -ne 0 ]]; then
  outcome="FAIL exit $status"
elif [[ -z $verdict ]]; then
  outcome="FAIL no verdict"
elif [[ $verdict != "PASS $test_name" && $verdict != "PASS $top" ]]; then
  outcome="FAIL verdict '$verdict'"
else
  outcome=PASS
fi

# Record and report
word=${outcome%% *}
reason=${outcome#"$word"}
reason=${reason# }
echo "$outcome" >"$result"
printf '%-7s %-40s %4ds  %s%s\n' "$word" "$run" "$elapsed" "$log" "${reason:+ ($reason)}"
