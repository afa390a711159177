#!/usr/bin/env bash
# Formal proofs
set -u

if [[ $# -lt 2 ]]; then
  echo "usage: $0 WORK_DIR PROOF..." >&2
  exit 2
fi
here=$(cd "$(dirname "$0")" && pwd)
work=$1
shift
limit=${FORMAL_TIME_LIMIT:-300}

# Check the tools
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found" >&2
    exit 1
  fi
done
if [[ ! -x /usr/bin/time ]]; then
  echo "formal: /usr/bin/time not found" >&2
  exit 1
fi
mkdir -p "$work"

failures=0
total_cpu=0
rows=()

# Describe the method from the .sby file
method_of() {
  local file=$1 mode engine depth
  mode=$(awk '$1 == "mode" {print $2; exit}' "$file")
  engine=$(awk '/^\[engines\]/ {getline; print $1, $2; exit}' "$file")
  depth=$(awk '$1 == "depth" {print $2; exit}' "$file")
  case "$mode/$engine" in
    prove/smtbmc*) echo "k-induction, depth ${depth:-20}" ;;
    bmc/*) echo "bounded to depth ${depth:-20}" ;;
    cover/*) echo "cover, depth ${depth:-20}" ;;
    *) echo "unknown" ;;
  esac
}

for proof in "$@"; do
  file=$here/$proof.sby
  log=$work/$proof.log
  if [[ ! -f $file ]]; then
    echo "formal: $file is missing" >&2
    failures=$((failures + 1))
    rows+=("$(printf '%-18s %-24s %-9s %8s' "$proof" "-" "MISSING" "-")")
    continue
  fi
  method=$(method_of "$file")
  echo "formal: $proof ($method)"

  # Run one proof and measure its processor time
  status=0
  (cd "$here" && TMPDIR=/tmp /usr/bin/time -f '%U %S' -o "$work/$proof.time" \
    timeout --kill-after=10 "$limit" sby -f -d "$work/$proof" "$proof.sby" prove) \
    >"$log" 2>&1 </dev/null || status=$?
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {printf "%.1f", $1 + $2}' "$work/$proof.time" 2>/dev/null)
  cpu=${cpu:-0}
  total_cpu=$(awk -v a="$total_cpu" -v b="$cpu" 'BEGIN {printf "%.1f", a + b}')

  # Read the verdict
  # Only a DONE line with PASS and a matching method line is a pass.
  result=FAIL
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    result=TIMEOUT
  elif grep -q 'DONE (PASS, rc=0)' "$log"; then
    case "$method" in
      k-induction*)
        if grep -q 'summary: successful proof by k-induction' "$log"; then
          result=PASS
        else
          result=UNPARSED
        fi
        ;;
      bounded* | cover*)
        if grep -qE 'engine_0 \((smtbmc [a-z]+|abc bmc3)\) returned (pass|PASS)' "$log"; then
          result=PASS
        else
          result=UNPARSED
        fi
        ;;
      *) result=UNPARSED ;;
    esac
  elif grep -q 'DONE (UNKNOWN' "$log"; then
    result=UNDECIDED
  fi

  if [[ $result != PASS ]]; then
    failures=$((failures + 1))
    grep -E 'Assert failed|failed assertion|counterexample trace|ERROR' "$log" | head -n 10 >&2 || true
    echo "formal: $proof $result, log $log" >&2
  fi
  echo "formal: $proof $result in $cpu s"
  rows+=("$(printf '%-18s %-24s %-9s %8s' "$proof" "$method" "$result" "$cpu")")
done

# Print the summary
echo "formal: summary"
printf '%-18s %-24s %-9s %8s\n' proof method result "cpu s"
for row in "${rows[@]}"; do
  echo "$row"
done
printf '%-18s %-24s %-9s %8s\n' total "" "" "$total_cpu"
echo "$(($# - failures)) passed, $failures failed"
if [[ $failures -ne 0 ]]; then
  echo "formal: $failures of $# proofs did not pass" >&2
  exit 1
fi
echo "formal: $# proofs passed"
