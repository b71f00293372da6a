+incdir+rtl/include
rtl/chn_power.v
dv/checkers/chn_power_chk.sv
dv/switch/tb_power.sv
