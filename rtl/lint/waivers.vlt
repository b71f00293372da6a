`verilator_config

// The clock-gate wrapper models the integrated clock-gating cell's enable latch
lint_off -rule LATCH -file "*rtl/chn_clock_gate.v"

// The reset synchronizer's last stage is the released reset, used asynchronously by design
lint_off -rule SYNCASYNCNET -file "*rtl/chn_reset_sync.v"
