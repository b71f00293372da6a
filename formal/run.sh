#!/usr/bin/env bash
# Run every formal proof and report each one

set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${1:-build/formal}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
jobs="${FORMAL_JOBS:-$(nproc 2>/dev/null || echo 2)}"
limit="${FORMAL_TIMEOUT:-1800}"

# Proof name, sby file and task
proofs=(
  "cmdq chn_cmdq.sby prove"
  "cmdq_one_port chn_cmdq.sby prove_one_port"
  "timing_6400 chn_timing.sby prove_6400"
  "timing_3200 chn_timing.sby prove_3200"
  "timing_1600 chn_timing.sby prove_1600"
  "refresh chn_refresh.sby prove_limit1"
  "refresh_limit2 chn_refresh.sby prove_limit2"
  "regulator_small chn_regulator.sby prove_small"
  "regulator_large chn_regulator.sby prove_large"
  "regulator_stale chn_regulator.sby prove_stale"
  "regulator_cover chn_regulator.sby cover"
  "regulator_stale_cover chn_regulator.sby cover_stale"
  "refresh_cover chn_refresh.sby cover"
  "cmdq_cover chn_cmdq.sby cover"
  "timing_cover chn_timing.sby cover"
)

# Run one proof; a wall-clock limit, an error or an undecided result is a failure
run_one() {
  local name="$1" file="$2" task="$3"
  local dir="$out/$name"
  local start=$SECONDS
  local rc
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$file" "$task" > "$out/$name.log" 2>&1)
  rc=$?
  local status="FAIL"
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$out/$name.log"; then
    status="PASS"
  fi
  echo "$status $name $((SECONDS - start))s" > "$out/$name.result"
  echo "formal: done $name, $status in $((SECONDS - start)) s"
}

echo "formal: ${#proofs[@]} proofs, $jobs at a time, results in $out"
running=0
for p in "${proofs[@]}"; do
  set -- $p
  echo "formal: start $1"
  run_one "$1" "$2" "$3" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Summarize in the listed order
passed=0
failed=0
for p in "${proofs[@]}"; do
  set -- $p
  if [ -f "$out/$1.result" ] && grep -q "^PASS " "$out/$1.result"; then
    echo "PASS $1"
    passed=$((passed + 1))
  else
    echo "FAIL $1"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
