#!/usr/bin/env bash
# Synthesize one build on the ASAP7 slow corner and report timing and area
set -eu
build=${1:-large}
out=${2:-build/synth_$build}
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
mkdir -p "$out"

libs=(
  --lib "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  --lib "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  --lib "$lib_dir/fakeregfile_32x46.lib"
  --lib "$lib_dir/fakeregfile_64x64.lib"
  --lib "$lib_dir/fakeregfile_128x64.lib"
)

echo "synth: $build build into $out"
gatesyn --top chn_dmc "${libs[@]}" --sdc syn/chn_dmc.sdc --same-polarity \
  --dont-use 'SDF*' --threads "${NUM_CORES:-$(nproc)}" -D CHN_ASAP7_CELLS \
  -f "rtl/$build.f" -o "$out/chn_dmc.v" 2>&1 | tee "$out/synth.log"
