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

echo "synth: $build build into $out"
SYN_TOP=chn_dmc SYN_OUT="$out" SYN_THREADS="${NUM_CORES:-$(nproc)}" SYN_LIBS="${libs[*]}" \
  SYN_FILES="${files[*]}" SYN_PARAMS="${params[*]}" \
  gatesyn tools/synth.tcl > "$out/synth.log" 2>&1 || status=$?
grep -v "SV-276" "$out/synth.log" | grep -E "^(Note|Warning|ERROR)" || true

# Layout estimate: the latest paths of each module
sed -n '/^Module /,/^Endpoints by slack/p' "$out/synth.log" > "$out/synth_estimate.txt"
echo "synth: estimate report in $out/synth_estimate.txt"

# Every endpoint's slack, summed up by unit
sed -n '/^Endpoints by slack/,$p' "$out/synth.log" > "$out/synth_endpoints.txt"
python3 syn/paths_by_unit.py "$out/synth_endpoints.txt" > "$out/synth_units.txt"
head -40 "$out/synth_units.txt"
exit "${status:-0}"
