#!/usr/bin/env bash
# Ordering model runs
# Usage: model/run.sh [build-folder]

set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$(mktemp -d)}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$out"

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found (the models need the rumur package and a C compiler)"
    exit 1
  fi
done

# One line per run: name, model, expected message ("-" for none), sed edits.
# The message model is split in two so that each run stays inside the limit.
# A planted fault must fail with its own message, which shows that the check
# can catch it.
runs=(
  "ordering_ids|ordering.m|-|s/^  LIMIT : true;/  LIMIT : false;/;s/^  MAXSW : 1;/  MAXSW : 0;/"
  "ordering_switch|ordering.m|-|s/^  ERRORS : true;/  ERRORS : false;/;s/^  NID : 2;/  NID : 1;/"
  "pick|pick.m|-|"
  "row_freed_at_issue|ordering.m|read returned data of another line|s/^  VARIANT : 0;/  VARIANT : 1;/;s/^  LIMIT : true;/  LIMIT : false;/;s/^  MAXSW : 1;/  MAXSW : 0;/;s/^  ERRORS : true;/  ERRORS : false;/"
  "no_limit_exception|ordering.m|deadlock|s/^  VARIANT : 0;/  VARIANT : 2;/;s/^  ERRORS : true;/  ERRORS : false;/;s/^  NID : 2;/  NID : 1;/"
  "error_out_of_order|ordering.m|out of AXI order|s/^  VARIANT : 0;/  VARIANT : 3;/;s/^  LIMIT : true;/  LIMIT : false;/;s/^  MAXSW : 1;/  MAXSW : 0;/"
  "no_cross_queue_link|ordering.m|read missed a write whose B preceded its AR|s/^  VARIANT : 0;/  VARIANT : 4;/;s/^  LIMIT : true;/  LIMIT : false;/;s/^  MAXSW : 1;/  MAXSW : 0;/;s/^  ERRORS : true;/  ERRORS : false;/"
  "link_not_cleared|pick.m|candidate waits on a link|s/^  VARIANT : 0;/  VARIANT : 1;/"
  "stale_admission_tag|pick.m|tags match the bank state|s/^  VARIANT : 0;/  VARIANT : 2;/"
  "batch_watermarks_only|pick.m|deadlock|s/^  VARIANT : 0;/  VARIANT : 3;/"
  "no_staleness_rule|pick.m|stale candidate no longer queued|s/^  VARIANT : 0;/  VARIANT : 4;/"
  "read_linked_first|pick.m|same-line entries issued out of admission order|s/^  VARIANT : 0;/  VARIANT : 5;/"
  "held_not_excluded|pick.m|duplicate issue|s/^  VARIANT : 0;/  VARIANT : 6;/"
)

# Generate and compile one verifier
build() {
  local name=$1 model=$2 edits=$3
  local base="$out/$name"
  sed -e "${edits:-p;d}" "$here/$model" > "$base.m" &&
    rumur --output "$base.c" "$base.m" > "$base.gen.log" 2>&1 &&
    cc -O2 -mcx16 -o "$base" "$base.c" -lpthread > "$base.cc.log" 2>&1
}

# Build every verifier in parallel
echo "models: generating and compiling ${#runs[@]} verifiers"
pids=()
for entry in "${runs[@]}"; do
  IFS='|' read -r name model expect edits <<< "$entry"
  build "$name" "$model" "$edits" &
  pids+=($!)
done
built=()
for i in "${!runs[@]}"; do
  if wait "${pids[$i]}"; then
    built[$i]=1
  else
    built[$i]=0
  fi
done

# Check each verifier in turn with the time limit
failures=0
for i in "${!runs[@]}"; do
  IFS='|' read -r name model expect edits <<< "${runs[$i]}"
  base="$out/$name"
  if [ "${built[$i]}" != 1 ]; then
    echo "FAIL: $name did not build (see $base.gen.log and $base.cc.log)"
    failures=$((failures + 1))
    continue
  fi
  echo "model $name: checking (limit ${limit}s)"
  start=$SECONDS
  timeout "$limit" "$base" > "$base.log" 2>&1
  rc=$?
  took=$((SECONDS - start))
  if [ $rc -eq 124 ]; then
    echo "FAIL: $name ran past ${limit}s"
    failures=$((failures + 1))
    continue
  fi
  if [ "$expect" = "-" ]; then
    states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$base.log" | tail -1 | awk '{print $1}')
    if [ $rc -eq 0 ] && grep -q 'No error found' "$base.log"; then
      echo "PASS: $name, ${states:-unknown} states, ${took}s"
    else
      echo "FAIL: $name reported an error (see $base.log)"
      grep -E -A2 '(error trace for the error|not hit)' "$base.log" | head -6
      failures=$((failures + 1))
    fi
  else
    if [ $rc -ne 0 ] && grep -qF "$expect" "$base.log"; then
      echo "PASS: fault $name caught (\"$expect\"), ${took}s"
    else
      echo "FAIL: fault $name not caught as \"$expect\" (see $base.log)"
      failures=$((failures + 1))
    fi
  fi
done

echo "$((${#runs[@]} - failures)) passed, $failures failed"
[ $failures -eq 0 ]
