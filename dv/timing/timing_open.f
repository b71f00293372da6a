+incdir+rtl/include
rtl/chn_timing_cnt.v
rtl/chn_timing_bus.v
rtl/chn_timing_bank.v
rtl/chn_timing_banks.v
rtl/chn_timing_glob.v
rtl/chn_timing_ready.v
rtl/chn_timing.v
dv/checkers/chn_timing_chk.sv
dv/timing/chn_timing_open_chk.sv
dv/timing/tb_timing.sv
