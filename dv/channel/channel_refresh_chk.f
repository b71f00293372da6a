-f dv/channel/channel.f
dv/checkers/chn_refresh_formal_chk.sv
