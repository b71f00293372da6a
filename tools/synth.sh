#!/usr/bin/env bash
# Synthesize one build on the ASAP7 slow corner and report timing and area
set -euo pipefail
build=${1:-large}
out=${2:-build/synth_$build}
if [ -z "${FLOW_HOME:-}" ]; then
  echo "synth: FLOW_HOME is not set; point it at the OpenROAD flow folder that holds platforms/asap7"
  exit 1
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"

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

# Sources and parameters of the build's file list
files=()
params=()
read_list() {
  local word
  for word in $(grep -v '^#' "$1"); do
    case "$word" in
      -f) ;;
      +incdir+*) ;;
      -G*) params+=("${word#-G}") ;;
      *.f) read_list "$word" ;;
      *) files+=("$word") ;;
    esac
  done
}
read_list "rtl/$build.f"

# The run record turns a constraint that fails (SDC-002) into a failed run, where a plain run
# would only warn and go on with the rest of the constraints
echo "synth: $build build into $out"
rm -f "$out/synth.run.json"
SYN_TOP=chn_dmc SYN_OUT="$out" SYN_THREADS="${NUM_CORES:-$(nproc)}" SYN_LIBS="${libs[*]}" \
  SYN_FILES="${files[*]}" SYN_PARAMS="${params[*]}" \
  gatesyn --run-record "$out/synth.run.json" tools/synth.tcl > "$out/synth.log" 2>&1 || status=$?
grep -v "SV-276" "$out/synth.log" | grep -E "^(Note|Warning|ERROR)" || true

# Layout estimate: the latest paths of each module
sed -n '/^Module /,/^Endpoints by slack/p' "$out/synth.log" > "$out/synth_estimate.txt"
echo "synth: estimate report in $out/synth_estimate.txt"

# Every endpoint's slack, summed up by unit
sed -n '/^Endpoints by slack/,$p' "$out/synth.log" > "$out/synth_endpoints.txt"
python3 syn/paths_by_unit.py "$out/synth_endpoints.txt" > "$out/synth_units.txt"
head -40 "$out/synth_units.txt"

# Paths between the clocks: endpoints and worst setup slack each way. Synthesis times no hold,
# so the minimum delays of these paths are checked in layout alone.
sed -n '/^Crossing paths$/,/^End of crossing paths$/p' "$out/synth.log" > "$out/synth_crossing.txt"
if ! awk '
  /^Crossing paths$/ { begun = 1; next }
  /^Clocks [0-9]+$/ { clocks = $2; next }
  /^From [a-z]+ to [a-z]+$/ { way = $2 " to " $4; ways[++count] = way; ends[way] = 0; next }
  /^Endpoint .*, slack -?[0-9.]+/ && way != "" {
    match($0, /, slack -?[0-9.]+/)
    slack = substr($0, RSTART + 8, RLENGTH - 8) + 0
    if (!((way, $2) in seen)) { seen[way, $2] = 1; ends[way]++ }
    if (!(way in worst) || slack < worst[way]) { worst[way] = slack }
    next
  }
  /^no path is found$/ && way != "" { next }
  /^(Note|Warning): / { next }
  /^End of crossing paths$/ { ended = 1; next }
  { print "synth: FAIL unparsed line in the crossing report: " $0; bad = 1 }
  END {
    if (!begun || !ended || clocks == "") {
      print "synth: FAIL the crossing report is missing"
      exit 1
    }
    if (clocks == 2 && count != 2) {
      print "synth: FAIL the crossing report lacks a direction"
      exit 1
    }
    if (clocks < 2) { print "synth: crossing: one clock, no paths between clocks" }
    for (i = 1; i <= count; i++) {
      way = ways[i]
      if (ends[way] == 0) {
        print "synth: FAIL no timed path from " way
        bad = 1
      } else {
        printf "synth: crossing %s: %d endpoints, worst setup slack %.1f ps\n", way, ends[way], worst[way]
      }
    }
    exit bad
  }' "$out/synth_crossing.txt"; then
  [ "${status:-0}" -ne 0 ] || status=1
fi
exit "${status:-0}"
