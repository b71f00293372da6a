#!/usr/bin/env bash
# Run the top-level smoke test and the reset check on a synthesized netlist
set -u
build=${1:-large}
netlist=${2:-build/synth_$build/chn_dmc.v}
out=${3:-build/gates_$build}
if [ -z "${FLOW_HOME:-}" ]; then
  echo "gates: FLOW_HOME is not set; point it at the OpenROAD flow folder that holds platforms/asap7"
  exit 1
fi
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

if [ ! -f "$netlist" ]; then
  echo "FAIL gates_$build: no netlist at $netlist"
  exit 1
fi

# Refuse a netlist that is older than the RTL it stands for
newer=$(find rtl -type f -newer "$netlist" | head -3 | tr '\n' ' ')
if [ -n "$newer" ]; then
  echo "FAIL gates_$build: $netlist is older than the RTL (${newer}...); synthesize it again"
  exit 1
fi

case "$build" in
  large) small=0 channels=2 ports=6 ;;
  small) small=1 channels=1 ports=3 ;;
  *) echo "FAIL gates: unknown build $build"; exit 1 ;;
esac

# Rename the netlist's top so that the sized wrapper can take the testbench's parameters
sed 's/^module chn_dmc(/module chn_dmc_netlist(/' "$netlist" > "$out/chn_dmc_netlist.v"
if ! grep -q "^module chn_dmc_netlist(" "$out/chn_dmc_netlist.v"; then
  echo "FAIL gates_$build: no module chn_dmc in $netlist"
  exit 1
fi

cells=("$cell_dir"/*RVT*.v "$cell_dir"/empty.v)
common=(--timescale 1ps/1ps -nospecify +incdir+rtl/include "$out/chn_dmc_netlist.v" "${cells[@]}"
  -f dv/models/macros.f dv/gates/chn_dmc_sized.sv)
failed=0

# Top-level smoke test on the netlist
echo "gates: $build: smoke test of tb_top on $netlist"
if poppy sim "${common[@]}" +define+CHN_GATE_LEVEL dv/models/chn_dv_pkg.sv \
  dv/models/chn_lpddr5_model.sv dv/models/chn_phy_model.sv dv/tb/chn_mem_model.sv \
  dv/tb/chn_axi_bfm.sv dv/tb/chn_apb_bfm.sv dv/tb/tb_top.sv --top tb_top -G SMALL=$small \
  --seed 1 +TEST=smoke +SEED=1 > "$out/smoke.log" 2>&1 &&
  grep -q "^PASS smoke" "$out/smoke.log"; then
  echo "PASS gates_smoke_$build"
else
  echo "FAIL gates_smoke_$build (see $out/smoke.log)"
  tail -5 "$out/smoke.log"
  failed=$((failed + 1))
fi

# Control outputs after reset from unknown state
echo "gates: $build: reset check from unknown state"
if poppy sim "${common[@]}" dv/gates/tb_gates_reset.sv --top tb_gates_reset \
  -G NUM_CH=$channels -G NUM_PORTS=$ports --seed 1 > "$out/reset.log" 2>&1 &&
  grep -q "^PASS gates_reset" "$out/reset.log"; then
  echo "PASS gates_reset_$build"
else
  echo "FAIL gates_reset_$build (see $out/reset.log)"
  tail -8 "$out/reset.log"
  failed=$((failed + 1))
fi
[ "$failed" -eq 0 ]
