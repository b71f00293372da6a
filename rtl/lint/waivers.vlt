`verilator_config

// The clock-gate wrapper models the integrated clock-gating cell's enable latch
lint_off -rule LATCH -file "*rtl/chn_clock_gate.v"

// Shared localparam include files define constants that not every module uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"
