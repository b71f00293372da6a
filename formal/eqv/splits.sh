#!/usr/bin/env bash
# Prove unit splits equal to the code before them

set -u -o pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="${1:-build/split_proofs}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"

# Name, split commit and proof; each proof compares the commit with its parent. A proof is an
# eqy file, or for Yosys's equivalence passes the top module, the instances that the split
# created (OLD=NEW for an instance that moved), the wires that the split gave another meaning,
# the top's parameters and "cut" where only the moved logic is compared, separated by colons,
# with commas within a field. The command queue and the top are too large to compare whole (the
# small build's command queue left over 120,000 pairs for the passes, and the top over a
# million), so their proofs cut out every instance of a module that the split did not change.
splits=(
  "timing_ready f42566f809b52b49ca12d0ef698ac95078ca9494 chn_timing:u_ready::"
  "switch_chan cd003574a4d6b40cef61e98ded356f7bedbb171d chn_switch:u_chan:drain_done:"
  "switch_chan_small cd003574a4d6b40cef61e98ded356f7bedbb171d chn_switch:u_chan:drain_done:NUM_CH=1"
  "timing_banks 46c407705095ed8e792e14819b566fa99d749c02 chn_timing:u_banks::"
  "switch_times 043dfef550f411ec0f339d5ab0e36836be720f15 split_switch.eqy"
  "switch_times_small 043dfef550f411ec0f339d5ab0e36836be720f15 split_switch_small.eqy"
  "regfile_cfg c61d096017faa953bcb7917137a10bb94634ae1e chn_regfile:u_cfg::"
  "regfile_cfg_small c61d096017faa953bcb7917137a10bb94634ae1e chn_regfile:u_cfg::NUM_CH=1,NUM_PORTS=3,RQ_DEPTH=32,WQ_DEPTH=16,CAP_RESET=32"
  "cmdq_ctrl_wdata 7c08854514fdb3bc0c1782569bb4c821d8193dca chn_cmdq:u_ctrl,u_wdata=u_wdata.u_ram,u_wdata:::cut"
  "cmdq_ctrl_wdata_small 7c08854514fdb3bc0c1782569bb4c821d8193dca chn_cmdq:u_ctrl,u_wdata=u_wdata.u_ram,u_wdata::NUM_PORTS=3,RQ_DEPTH=32,WQ_DEPTH=16:cut"
  "port_array 109da9cf05834294ca669cffff422b29ac4e2c1a chn_dmc:u_port_array:::cut"
  "port_array_small 109da9cf05834294ca669cffff422b29ac4e2c1a chn_dmc:u_port_array::NUM_CH=1,NUM_PORTS=3,RQ_DEPTH=32,WQ_DEPTH=16,CAP_RESET=32:cut"
)

# Prove with Yosys's equivalence passes, for a design with too many matched points for eqy's
# partitions; the proof script reads gold.f and gate.f in its own folder
prove_equiv() {
  local top instance unpaired params cut
  IFS=: read -r top instance unpaired params cut <<< "$1"
  local gold="$2" gate="$3" work="$4" commit="$5"
  local config="$here/split_equiv.tcl"
  local changed=""

  # A cut proof takes the modules outside the split as they are, so their sources must be the same
  # on both sides: list the modules of the files that the split changed, and refuse any other
  # change under rtl/ but the file lists
  if [ -n "$cut" ]; then
    local file files
    if ! files="$(git -C "$root" diff --name-only "$commit^" "$commit" -- rtl)"; then
      echo "eqv: FAIL $top split at $instance (no list of the files that the split changed)"
      return 1
    fi
    for file in $files; do
      case "$file" in
        *.f) ;;
        *.v)
          changed="$changed $(cat "$gold/$file" "$gate/$file" 2>/dev/null |
            sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p')"
          ;;
        *)
          echo "eqv: FAIL $top split at $instance (the split changed $file, which any module may read)"
          return 1
          ;;
      esac
    done
    changed="$(printf '%s\n' $changed | sort -u | tr '\n' ' ')"
    echo "eqv: modules that the split changed: $changed"
  fi
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$gold" "$work/gold"
  ln -s "$gate" "$work/gate"
  for side in gold gate; do
    {
      sed -e "s#^+incdir+rtl/#+incdir+$side/rtl/#" -e "s#^rtl/#$side/rtl/#" \
        "$work/$side/rtl/chn_dmc.f" &&
        sed -e "s#^dv/#$side/dv/#" "$work/$side/dv/models/macros.f"
    } > "$work/$side.f" || return 1
  done
  echo "eqv: $top split at $instance${params:+ with $params} in $work"
  (cd "$work" && SPLIT_TOP="$top" SPLIT_INSTANCE="${instance//,/ }" \
    SPLIT_UNPAIRED="${unpaired//,/ }" \
    SPLIT_PARAMS="${params//,/ }" SPLIT_CUT="$cut" SPLIT_CHANGED="$changed" \
    timeout "${EQV_TIMEOUT:-2700}" yosys -ql equiv.log -c "$config" > equiv.out 2>&1)
  local rc=$?
  if [ "$rc" -eq 0 ] && grep -q "Equivalence successfully proven" "$work/equiv.log"; then
    grep -h "wires moved from\|instances cut out" "$work/equiv.out"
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
  if ! git -C "$root" archive "$commit^" rtl dv/models | tar -x -C "$dir/gold" ||
    ! git -C "$root" archive "$commit" rtl dv/models | tar -x -C "$dir/gate"; then
    echo "splits: $name has no sources for ${commit:0:7} or its parent in this clone"
  elif [ "${proof%.eqy}" = "$proof" ]; then
    prove_equiv "$proof" "$dir/gold" "$dir/gate" "$dir/run" "$commit" && status="PASS"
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
