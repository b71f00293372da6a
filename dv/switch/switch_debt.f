+incdir+rtl/include
rtl/chn_switch_debt.v
dv/switch/tb_switch_debt.sv
