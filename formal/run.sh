#!/usr/bin/env bash
# Run the formal proofs of one set and report each one

set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${1:-build/formal}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
jobs="${FORMAL_JOBS:-$(nproc 2>/dev/null || echo 2)}"
limit="${FORMAL_TIMEOUT:-1800}"
proof_set="${2:-ci}"

# Proof name, sby file, task and the runs it belongs to. CI runs the proof that covers most of
# each property: the timing proof across swaps, at every rate with the banks in different bank
# groups, the two-port swap proof, the debt proof at every limit from 2 with its tick proof, and
# the bucket proof at four-entry queues. The release runs all of them with the cover runs.
proofs=(
  "cmdq chn_cmdq.sby prove ci"
  "cmdq_one_port chn_cmdq.sby prove_one_port full"
  "timing_6400 chn_timing.sby prove_6400 full"
  "refresh_cover chn_refresh.sby cover full"
  "timing_cover chn_timing.sby cover full"
  "timing_3200 chn_timing.sby prove_3200 full"
  "timing_1600 chn_timing.sby prove_1600 full"
  "timing_same_group chn_timing.sby prove_same_group full"
  "timing_same_group_3200 chn_timing.sby prove_same_group_3200 full"
  "timing_same_group_1600 chn_timing.sby prove_same_group_1600 full"
  "timing_swap chn_timing.sby prove_swap ci"
  "timing_swap_group chn_timing.sby prove_swap_group full"
  "timing_cover_swap chn_timing.sby cover_swap full"
  "timing_cover_group_3200 chn_timing.sby cover_group_3200 full"
  "timing_cover_group_1600 chn_timing.sby cover_group_1600 full"
  "refresh_limit2 chn_refresh.sby prove_limit2 ci"
  "refresh chn_refresh.sby prove_limit1 full"
  "refresh_tick chn_refresh.sby tick_limit1 full"
  "refresh_tick_limit2 chn_refresh.sby tick_limit2 ci"
  "refresh_room2 chn_refresh.sby prove_room2 full"
  "refresh_tick_room2 chn_refresh.sby tick_room2 full"
  "refresh_mr4_jump chn_refresh.sby prove_mr4_jump full"
  "cmdq_cover chn_cmdq.sby cover full"
  "regulator_small chn_regulator.sby prove_small ci"
  "regulator_large chn_regulator.sby prove_large full"
  "regulator_stale chn_regulator.sby prove_stale full"
  "regulator_cover chn_regulator.sby cover full"
  "regulator_stale_cover chn_regulator.sby cover_stale full"
)

# Keep the CI proofs unless the release set is asked for
if [ "$proof_set" = ci ]; then
  mapfile -t proofs < <(printf '%s\n' "${proofs[@]}" | awk '$4 == "ci"')
elif [ "$proof_set" != full ]; then
  echo "formal: unknown proof set $proof_set, expected ci or full"
  echo "0 passed, 1 failed"
  exit 1
fi

# Start the longest first by the table of step durations, and a proof it does not list before all
mapfile -t proofs < <(for p in "${proofs[@]}"; do
  set -- $p
  awk -v step="formal:$1" -v proof="$p" '$1 == step {seconds = $2}
    END {print (seconds == "" ? 1e9 : seconds), proof}' "$here/../dv/durations.tsv"
done | sort -s -k1,1gr | cut -d' ' -f2-)

# Count the solver processes of one proof: one per engine, and two for an smtbmc engine in
# prove mode, whose base case and induction run at once
solvers() {
  (cd "$here" && sby --dumpcfg "$1" "$2") | awk '
    /^\[/ {section = $0; next}
    section == "[options]" && $1 == "mode" {mode = $2}
    section == "[engines]" && NF {engines++; if ($1 == "smtbmc") smtbmc++}
    END {n = engines + (mode == "prove" ? smtbmc : 0); print (n > 0 ? n : 1)}'
}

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
  # Read the CPU ticks of this subshell's finished children
  local self=$BASHPID cpu
  cpu=$(awk '{print $16 + $17}' "/proc/$self/stat")
  cpu=$((cpu / $(getconf CLK_TCK)))
  echo "$status $name $((SECONDS - start))s ${cpu}cpu" > "$out/$name.result"
  echo "formal: done $name, $status in $((SECONDS - start)) s, $cpu cpu s"
}

# Each proof holds a slot of the shared job pool when CI names one, else one of its own count
if [ -n "${JOB_POOL:-}" ]; then
  exec 9<> "$JOB_POOL"
  echo "formal: ${#proofs[@]} proofs of the $proof_set set on the shared job pool, results in $out"
else
  rm -f "$out/slots"
  mkfifo "$out/slots"
  exec 9<> "$out/slots"
  for ((i = 0; i < jobs; i++)); do printf + >&9; done
  echo "formal: ${#proofs[@]} proofs of the $proof_set set, $jobs at a time, results in $out"
fi
cores=$(nproc 2>/dev/null || echo 2)
[ -n "${JOB_POOL:-}" ] || cores=$jobs
for p in "${proofs[@]}"; do
  set -- $p
  # Hold a slot for each solver process, but never more slots than the pool has
  slots=$(solvers "$2" "$3")
  [ "$slots" -le "$cores" ] || slots=$cores
  [ "$slots" -ge 1 ] || slots=1
  for ((s = 0; s < slots; s++)); do
    # Wait for a slot; in the shared pool, behind any longer step of another runner
    if [ -n "${JOB_POOL:-}" ]; then
      python3 "$here/../dv/job_slots.py" take "formal:$1" "$limit" || exit 1
    else
      IFS= read -r -n 1 -u 9 _
    fi
  done
  echo "formal: start $1 on $slots slot$([ "$slots" = 1 ] || echo s)"
  { run_one "$1" "$2" "$3"; for ((s = 0; s < slots; s++)); do printf + >&9; done; } &
done
wait

# Summarize in the listed order
passed=0
failed=0
cpu_total=0
for p in "${proofs[@]}"; do
  set -- $p
  [ -f "$out/$1.result" ] && cpu_total=$((cpu_total + $(sed -n 's/.* \([0-9]*\)cpu$/\1/p' "$out/$1.result")))
done
echo "formal: $cpu_total cpu s in ${#proofs[@]} proofs"

# Write the CPU seconds of each proof for the table of step durations, which a loaded machine
# stretches less than wall seconds
for p in "${proofs[@]}"; do
  set -- $p
  [ -f "$out/$1.result" ] && sed -n 's/^[A-Z]* \([^ ]*\) [0-9]*s \([0-9]*\)cpu$/formal:\1 \2/p' "$out/$1.result"
done > "$out/durations.tsv"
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
