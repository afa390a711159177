#!/usr/bin/env bash
# Summarize test runs
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 LOG_DIR KNOWN_FAILURES [RUN...]" >&2
  exit 2
fi
log_dir=$1
known_file=$2
shift 2

# Read known failures
declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=${reason:-no reason given}
  done <"$known_file"
fi

passed=0
failed=0
failures=()
known_lines=()

# Sort every run
for run in "$@"; do
  test_name=${run%.*}
  result_file=$log_dir/$run.result
  if [[ -f $result_file ]]; then
    outcome=$(<"$result_file")
  else
    outcome="FAIL no result"
  fi
  if [[ -n ${known[$test_name]+set} ]]; then
    if [[ $outcome == PASS ]]; then
      known_lines+=("known failure now passes: $run (${known[$test_name]})")
    else
      known_lines+=("known failure: $run ${outcome#FAIL } (${known[$test_name]})")
    fi
  elif [[ $outcome == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("FAIL $run (${outcome#FAIL })  $log_dir/$run.log")
  fi
done

# Print summary
echo "---- summary"
for line in "${failures[@]}" "${known_lines[@]}"; do
  echo "$line"
done
echo "$passed passed, $failed failed"

if [[ $# -eq 0 ]]; then
  echo "no test runs were registered" >&2
  exit 1
fi
[[ $failed -eq 0 ]]
