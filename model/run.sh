#!/usr/bin/env bash
# Model checks of the probe protocol, the link replay and the probe pipeline
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=${MODEL_BUILD_DIR:-${BUILD:-$root/build}/model}
limit=${MODEL_TIME_LIMIT:-300}
probe_k=${MODEL_PROBE_K:-"0 1 2 3 4"}
only=${MODEL_ONLY:-}

# Check the tools
for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found, install it first (Debian package rumur for rumur)" >&2
    exit 1
  fi
done
mkdir -p "$work"

jobs_max=${MODEL_JOBS:-${JOBS:-$(nproc)}}
failures=0
summary=()
names=()
declare -A source expect settings

# Copy a model with some constants replaced
configure() {
  local src=$1 dst=$2
  shift 2
  cp "$src" "$dst"
  local setting name value
  for setting in "$@"; do
    name=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $name: .*;" "$dst"; then
      echo "model: $src has no constant $name" >&2
      return 1
    fi
    sed -i "s/^  $name: .*;/  $name: $value;/" "$dst"
  done
}

# Record one configuration; expect is "pass" or the failure the run must report
add() {
  local name=$1
  if [ -n "$only" ] && ! [[ $name =~ $only ]]; then
    return
  fi
  names+=("$name")
  source[$name]=$2
  expect[$name]=$3
  shift 3
  settings[$name]="$*"
}

# Generate and compile one configuration
build() {
  local name=$1 base=$work/$1
  # shellcheck disable=SC2086
  configure "$root/model/${source[$name]}" "$base.m" ${settings[$name]} \
    && rumur --deadlock-detection stuck --threads "$jobs_max" --output "$base.c" "$base.m" \
      >"$base.gen.log" 2>&1 \
    && gcc -O2 -mcx16 -o "$base" "$base.c" -lpthread >"$base.cc.log" 2>&1
}

# Run one compiled configuration
check() {
  local name=$1 base=$work/$1
  if [ ! -x "$base" ]; then
    echo "model: $name: FAIL generation or compilation, see $base.gen.log and $base.cc.log"
    summary+=("$name FAIL build")
    failures=$((failures + 1))
    return
  fi

  echo "model: $name: checking"
  local start end status states verdict
  start=$(date +%s)
  timeout "$limit" "$base" >"$base.log" 2>&1
  status=$?
  end=$(date +%s)
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$base.log" | tail -1 | cut -d' ' -f1)
  states=${states:-?}

  if [ "$status" -eq 124 ]; then
    verdict="FAIL time-out after ${limit} s"
  elif [ "${expect[$name]}" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$base.log"; then
      verdict=pass
    else
      verdict="FAIL $(grep -m1 -E 'Assertion failed|invariant .* failed|deadlock|read of undefined|liveness|not hit' "$base.log" | sed 's/^[[:space:]]*//')"
    fi
  elif grep -qF "${expect[$name]}" "$base.log"; then
    verdict="pass (finds: ${expect[$name]})"
  else
    verdict="FAIL did not find: ${expect[$name]}"
  fi
  case $verdict in
    FAIL*) failures=$((failures + 1)) ;;
  esac
  echo "model: $name: $verdict, $states states, $((end - start)) s"
  summary+=("$name ${verdict%% *} $states states $((end - start)) s")
  rm -f "$base" "$base.c"
}

# Probe protocol, every scenario at every K
# Scenarios 1, 7 and 8 are cut down: their younger packet gets no extra early
# retries, scenario 7 a TTL of 8 and scenario 8 one link that may die.
# Scenarios 1 and 8 must also reach the cases listed as covers in the model.
cut_down() {
  case $1 in
    1) echo YOUNG_FREE=2 COVERS=1 ;;
    7) echo YOUNG_FREE=2 TTL_INIT=8 ;;
    8) echo YOUNG_FREE=2 DYN_LINK=3 COVERS=2 ;;
  esac
}

for scenario in 1 2 3 4 5 6 7 8; do
  for k in $probe_k; do
    # shellcheck disable=SC2046
    add "probe_s${scenario}_k$k" probe.m pass SCENARIO=$scenario K=$k K_SECOND=$k $(cut_down $scenario)
  done
done

# Two packets whose switch routers applied different K
for scenario in 1 2 3 4 6 7; do
  # shellcheck disable=SC2046
  add "probe_s${scenario}_k0_k4" probe.m pass SCENARIO=$scenario K=0 K_SECOND=4 $(cut_down $scenario)
  # shellcheck disable=SC2046
  add "probe_s${scenario}_k4_k1" probe.m pass SCENARIO=$scenario K=4 K_SECOND=1 $(cut_down $scenario)
done

# Replaced rules must still be caught
add probe_tail_frees_hop probe.m "circuit message for a released hop" \
  SCENARIO=1 K=0 TAIL_FREES_HOP=true
add probe_match_vc_only probe.m "circuit message for another circuit's hop" \
  SCENARIO=1 K=0 MATCH_TAG=false
add probe_discard_after_tail probe.m "flit of another circuit discarded" \
  SCENARIO=1 K=0 DISCARD_AFTER_TAIL=true
add probe_shared_ttl_unreachable probe.m "SLVERR for a packet that no link death cut" \
  SCENARIO=3 K=0 SHARED_TTL=true CLAIMS=false VERDICT=false CHECK_NEAR=false RETRY_RULE=0
add probe_no_verdict probe.m "retried after reaching a neighbor of its cut-off destination" \
  SCENARIO=6 K=0 VERDICT=false
add probe_shared_ttl_reachable probe.m "SLVERR for a packet that no link death cut" \
  SCENARIO=1 K=0 SHARED_TTL=true CLAIMS=false RETRY_RULE=0

# Link replay
add link link.m pass
# One fault is enough to find it, and with two the search on one thread runs
# past the time limit
add link_window_too_deep link.m "word accepted out of order or twice" REPLAY_DEPTH=16 FAULTS=1

# Probe pipeline
add probe_pipe probe_pipe.m pass
add probe_pipe_no_bypass probe_pipe.m "the message-level model" HAZARD_RULE=0
add probe_pipe_stall_only probe_pipe.m "the message-level model" HAZARD_RULE=1

# Stage 1 choice and the waits it gives, each wait in a run of its own, and the
# replaced rule that must miss the arrival bound
# The drain is cut to one cycle, which the bounds allow for, to keep the runs
# within the time limit.
add probe_pipe_order_arrival probe_pipe.m pass PART=1 DRAIN=1 OBSERVE=0
add probe_pipe_order_step probe_pipe.m pass PART=1 DRAIN=1 OBSERVE=1
add probe_pipe_order_other probe_pipe.m pass PART=1 DRAIN=1 OBSERVE=2
add probe_pipe_order_run2 probe_pipe.m pass PART=1 DRAIN=1 OBSERVE=0 RUN=2
add probe_pipe_one_round_robin probe_pipe.m "probe arrival waited longer than the bound" \
  PART=1 DRAIN=1 OBSERVE=0 PICK_RULE=0

# Build every configuration in parallel, then check them one at a time
echo "model: building ${#names[@]} configurations, $jobs_max at a time"
for name in "${names[@]}"; do
  rm -f "$work/$name"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  build "$name" &
done
wait

for name in "${names[@]}"; do
  check "$name"
done

echo
echo "model: summary"
for line in "${summary[@]}"; do
  echo "  $line"
done
echo "model: $((${#summary[@]} - failures)) passed, $failures failed"
[ "$failures" -eq 0 ]
