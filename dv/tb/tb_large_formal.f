-f dv/tb/tb_large.f
dv/checkers/chn_timing_formal_chk.sv
dv/checkers/chn_cmdq_formal_chk.sv
dv/checkers/chn_refresh_formal_chk.sv
dv/checkers/chn_regulator_formal_chk.sv
