-f dv/channel/channel.f
dv/checkers/chn_timing_formal_chk.sv
dv/checkers/chn_cmdq_formal_chk.sv
dv/checkers/chn_refresh_formal_chk.sv
