#!/usr/bin/env bash
# Synthesize, lay out, check and prove each unit of the layout list
set -u
out=${1:-build/pnr}
only=${2:-}
if [ -z "${FLOW_HOME:-}" ]; then
  echo "pnr: FLOW_HOME is not set; point it at the OpenROAD flow folder that holds platforms/asap7"
  exit 1
fi
flow_home=$FLOW_HOME
lib_dir=$flow_home/platforms/asap7/lib/NLDM
cores=${NUM_CORES:-3}
effort=${PNR_SYN_EFFORT:-2}
root=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/fakeregfile_32x46.lib"
  "$lib_dir/fakeregfile_64x64.lib"
  "$lib_dir/fakeregfile_128x64.lib"
)
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# Name the sources that the layouts are made from
commit=$(git rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git status --porcelain -- rtl syn 2>/dev/null)" ]; then
  commit="$commit with local changes"
fi
echo "pnr: RTL and layout settings of commit $commit"

failed=0
passed=0
while read -r unit top clocks params; do
  case "$unit" in "" | "#"*) continue ;; esac
  if [ -n "$only" ] && [ "$unit" != "$only" ]; then
    continue
  fi
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir/synth" "$dir/eq/in"
  # Take the parameters and the equivalence settings of the unit
  param_args=()
  param_list=""
  golden_x=free
  for p in $params; do
    case "$p" in
      rtl_x=any) golden_x=dont_care ;;
      rtl_x=*)
        echo "FAIL $unit settings ($p is not rtl_x=any)"
        failed=$((failed + 1))
        continue 2
        ;;
      *)
        param_args+=(-G "$p")
        param_list="$param_list $p"
        ;;
    esac
  done

  # A layout harness beside the layout settings joins units across their paths
  sources=(-f rtl/chn_dmc.f)
  if [ -f "syn/pnr/$top.v" ]; then
    sources+=("syn/pnr/$top.v")
  fi

  # Synthesize the unit at the slow corner. The run record makes a constraint that fails
  # (SDC-002) fail the run.
  echo "pnr: $unit: synthesis of $top$param_list at effort $effort"
  if ! gatesyn --run-record "$dir/synth/synth.run.json" \
    --top "$top" "${lib_args[@]}" --sdc syn/chn_dmc.sdc --same-polarity \
    --dont-use 'SDF*' --threads "$cores" --effort "$effort" -D CHN_ASAP7_CELLS \
    --stages "$dir/synth/stages" \
    "${sources[@]}" "${param_args[@]}" -o "$dir/synth/$top.v" > "$dir/synth/synth.log" 2>&1; then
    echo "FAIL $unit synthesis (see $dir/synth/synth.log)"
    failed=$((failed + 1))
    continue
  fi
  grep -E "FLOW-040|SDC-" "$dir/synth/synth.log" | sed "s/^/pnr: $unit: /"

  # Lay out the netlist under the stock flow
  echo "pnr: $unit: layout on $cores cores into $dir/flow"
  if ! make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    WORK_HOME="$dir/flow" PNR_UNIT="$unit" PNR_TOP="$top" \
    PNR_NETLIST="$dir/synth/$top.v" OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="$cores" > "$dir/flow.log" 2>&1; then
    echo "pnr: $unit: the flow stopped (see $dir/flow.log)"
    tail -5 "$dir/flow.log"
  fi

  # Read the flow's reports
  if ! python3 syn/pnr/check_reports.py --unit "$unit" --clocks "$clocks" --flow "$dir/flow"; then
    echo "FAIL $unit layout"
    failed=$((failed + 1))
  else
    echo "PASS $unit layout"
    passed=$((passed + 1))
  fi

  # Prove the routed netlist equal to the RTL
  routed=$(find "$dir/flow/results" -name 6_final.v | head -1)
  if [ -z "$routed" ]; then
    echo "FAIL $unit equivalence (no routed netlist)"
    failed=$((failed + 1))
    continue
  fi
  cp "$routed" "$dir/eq/in/routed.v"
  echo "pnr: $unit: reference of $top for the equivalence check"
  if ! gatesyn ref --top "$top" "${lib_args[@]}" -D CHN_ASAP7_CELLS "${sources[@]}" \
    "${param_args[@]}" -o "$dir/eq/in/ref.v" > "$dir/eq/ref.log" 2>&1; then
    echo "FAIL $unit equivalence (no reference, see $dir/eq/ref.log)"
    failed=$((failed + 1))
    continue
  fi
  clock_list=$(echo "$clocks" | sed "s/,/', '/g")
  lib_list=$(printf "'%s', " "${libs[@]}")
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${lib_list%, }]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['$clock_list']"
    echo "hints: ['$dir/synth/stages']"
    echo "budget_wall_s: ${EQ_BUDGET_S:-3600}"
    echo "threads: $cores"
    echo "report_json: 'eq_report.json'"
    echo "log_file: 'eq.log'"
    if [ "$clocks" != "${clocks/,/}" ]; then
      echo "control_rule: off"
    fi
  } > "$dir/eq/job.yaml"
  if [ "$golden_x" = dont_care ]; then
    echo "pnr: $unit: equivalence of the routed netlist to the RTL, where an unknown of the RTL may be any value"
  else
    echo "pnr: $unit: equivalence of the routed netlist to the RTL"
  fi
  (cd "$dir/eq" && eqcheck --config job.yaml > eqcheck.out 2>&1)
  status=$?
  tail -3 "$dir/eq/eqcheck.out" | sed "s/^/pnr: $unit: /"
  if [ "$status" -eq 0 ]; then
    echo "PASS $unit equivalence"
    passed=$((passed + 1))
  else
    echo "FAIL $unit equivalence (exit $status)"
    failed=$((failed + 1))
  fi
done < syn/pnr/units.list

echo "pnr: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
