dv/checkers/chn_apb_chk.sv
dv/checkers/chn_cmdq_formal_chk.sv
dv/checkers/chn_maint_chk.sv
dv/checkers/chn_phy_if_chk.sv
dv/checkers/chn_port_chk.sv
dv/checkers/chn_port_skid_chk.sv
dv/checkers/chn_power_chk.sv
dv/checkers/chn_queue_chk.sv
dv/checkers/chn_refresh_chk.sv
dv/checkers/chn_refresh_freeze_chk.sv
dv/checkers/chn_refresh_formal_chk.sv
dv/checkers/chn_regulator_chk.sv
dv/checkers/chn_regulator_formal_chk.sv
dv/checkers/chn_sched_chk.sv
dv/checkers/chn_switch_chk.sv
dv/checkers/chn_timing_chk.sv
dv/checkers/chn_timing_formal_chk.sv
