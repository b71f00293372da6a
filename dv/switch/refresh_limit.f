+incdir+rtl/include
rtl/chn_refresh.v
dv/checkers/chn_refresh_chk.sv
dv/switch/tb_refresh_limit.sv
