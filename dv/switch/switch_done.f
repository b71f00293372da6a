+incdir+rtl/include
rtl/chn_switch_chan.v
rtl/chn_switch_times.v
rtl/chn_switch.v
dv/checkers/chn_switch_chk.sv
dv/switch/chn_switch_done_chk.sv
dv/switch/tb_switch.sv
