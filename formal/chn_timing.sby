# No issued command breaks a programmed timing or power-state rule (two banks)
# Bounded proofs from reset: 7 cycles at 6400 (14 CK), 14 at 3200 (14 CK), 15 at 1600 (8 CK)
[tasks]
bmc_6400
bmc_3200
bmc_1600
cover any_rate

[options]
bmc_6400: mode bmc
bmc_6400: depth 7
bmc_3200: mode bmc
bmc_3200: depth 14
bmc_1600: mode bmc
bmc_1600: depth 15
cover: mode cover
cover: depth 30

[engines]
bmc_6400: smtbmc yices
bmc_3200: smtbmc yices
bmc_1600: smtbmc yices
cover: smtbmc bitwuzla

[script]
any_rate: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv
bmc_6400: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G RATE=0
bmc_3200: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G RATE=1
bmc_1600: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G RATE=2
prep -top chn_timing_fv
flatten
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq
# Hold both timing sets at arbitrary constants in place of loading them
cutpoint -undef c:$driver$dut.tset0* c:$driver$dut.tset1*
setundef -anyconst

[files]
rtl/include/chn_defs.vh ../rtl/include/chn_defs.vh
rtl/include/chn_regs.vh ../rtl/include/chn_regs.vh
rtl/chn_timing.v ../rtl/chn_timing.v
rtl/chn_timing_glob.v ../rtl/chn_timing_glob.v
rtl/chn_timing_bank.v ../rtl/chn_timing_bank.v
rtl/chn_timing_bus.v ../rtl/chn_timing_bus.v
rtl/chn_timing_cnt.v ../rtl/chn_timing_cnt.v
formal/chn_timing_fv.sv chn_timing_fv.sv

[file files.f]
rtl/chn_timing.v
rtl/chn_timing_glob.v
rtl/chn_timing_bank.v
rtl/chn_timing_bus.v
rtl/chn_timing_cnt.v
