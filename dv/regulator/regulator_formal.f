--timescale 1ns/1ps
+incdir+rtl/include
rtl/chn_regulator.v
dv/checkers/chn_regulator_chk.sv
dv/checkers/chn_regulator_formal_chk.sv
dv/regulator/tb_regulator.sv
