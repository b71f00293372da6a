#!/usr/bin/env bash
# Prove unit splits equal to the code before them

set -u -o pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="${1:-build/split_proofs}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"

# Name, split commit and proof; each proof compares the commit with its parent. A proof is an
# eqy file, or for Yosys's equivalence passes the top module, the instance that the split
# created, the wires that the split gave another meaning and the top's parameters, separated by
# colons, with commas within a field.
splits=(
  "timing_ready f42566f809b52b49ca12d0ef698ac95078ca9494 chn_timing:u_ready::"
  "switch_chan cd003574a4d6b40cef61e98ded356f7bedbb171d chn_switch:u_chan:drain_done:"
  "switch_chan_small cd003574a4d6b40cef61e98ded356f7bedbb171d chn_switch:u_chan:drain_done:NUM_CH=1"
  "timing_banks 46c407705095ed8e792e14819b566fa99d749c02 chn_timing:u_banks::"
  "switch_times 043dfef550f411ec0f339d5ab0e36836be720f15 split_switch.eqy"
  "switch_times_small 043dfef550f411ec0f339d5ab0e36836be720f15 split_switch_small.eqy"
)

# Prove with Yosys's equivalence passes, for a design with too many matched points for eqy's
# partitions; the proof script reads gold.f and gate.f in its own folder
prove_equiv() {
  local top instance unpaired params
  IFS=: read -r top instance unpaired params <<< "$1"
  local gold="$2" gate="$3" work="$4"
  local config="$here/split_equiv.tcl"
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$gold" "$work/gold"
  ln -s "$gate" "$work/gate"
  for side in gold gate; do
    sed -e "s#^+incdir+rtl/#+incdir+$side/rtl/#" -e "s#^rtl/#$side/rtl/#" \
      "$work/$side/rtl/chn_dmc.f" > "$work/$side.f" || return 1
  done
  echo "eqv: $top split at $instance${params:+ with $params} in $work"
  (cd "$work" && SPLIT_TOP="$top" SPLIT_INSTANCE="$instance" SPLIT_UNPAIRED="${unpaired//,/ }" \
    SPLIT_PARAMS="${params//,/ }" \
    timeout "${EQV_TIMEOUT:-2700}" yosys -ql equiv.log -c "$config" > equiv.out 2>&1)
  local rc=$?
  if [ "$rc" -eq 0 ] && grep -q "Equivalence successfully proven" "$work/equiv.log"; then
    grep -h "wires moved under" "$work/equiv.out" | tail -n 1
    grep -h "Of those cells" "$work/equiv.log" | tail -n 1
    echo "eqv: PASS $top split at $instance${params:+ with $params}"
    return 0
  fi
  tail -n 5 "$work/equiv.log"
  echo "eqv: FAIL $top split at $instance${params:+ with $params} (exit $rc)"
  return 1
}

passed=0
failed=0
results=()
for s in "${splits[@]}"; do
  set -- $s
  # Run only the named proofs when SPLITS lists some
  if [ -n "${SPLITS:-}" ] && ! [[ " $SPLITS " == *" $1 "* ]]; then
    continue
  fi
  name="$1"
  commit="$2"
  proof="$3"
  dir="$out/$name"
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  start=$SECONDS

  # Take both sides from history, so that no copy of old RTL is kept in the tree
  echo "splits: $name, ${commit:0:7}^ against ${commit:0:7}"
  status="FAIL"
  if ! git -C "$root" archive "$commit^" rtl | tar -x -C "$dir/gold" ||
    ! git -C "$root" archive "$commit" rtl | tar -x -C "$dir/gate"; then
    echo "splits: $name has no sources for ${commit:0:7} or its parent in this clone"
  elif [ "${proof%.eqy}" = "$proof" ]; then
    prove_equiv "$proof" "$dir/gold" "$dir/gate" "$dir/run" && status="PASS"
  elif bash "$here/prove.sh" "$here/$proof" "$dir/gold" "$dir/gate" "$dir/run"; then
    status="PASS"
  fi
  echo "splits: done $name, $status in $((SECONDS - start)) s"
  results+=("$status $name")
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

printf '%s\n' "${results[@]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
