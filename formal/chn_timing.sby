# No issued command breaks a programmed timing, power-state or data-bus slot rule
# Unbounded proofs by k-induction, at each rate with two banks, and with eight banks (two bank
# groups) at 6400 for the bank-group rules; rate and timing set fixed after reset
[tasks]
prove_6400 prove
prove_3200 prove
prove_1600 prove
prove_groups prove
cover

[options]
prove: mode prove
prove_6400: depth 3
prove_3200: depth 3
prove_1600: depth 4
prove_groups: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove_6400: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G RATE=0
prove_3200: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G RATE=1
prove_1600: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G RATE=2
prove_groups: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=8 -G RATE=0 -G PAR_MAX=7 -G LAT_MAX=7 -G XDSM_MAX=1
cover: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2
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
