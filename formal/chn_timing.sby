# No issued command breaks a programmed timing, power-state or data-bus slot rule
# Unbounded proofs by k-induction at each rate with two banks in different bank groups; rate
# and timing set fixed after reset
[tasks]
prove_6400 prove
prove_3200 prove
prove_1600 prove
cover

[options]
prove: mode prove
prove_6400: depth 3
prove_3200: depth 3
prove_1600: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove_6400: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G RATE=0
prove_3200: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G RATE=1
prove_1600: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G RATE=2
cover: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4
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
rtl/chn_timing_ready.v ../rtl/chn_timing_ready.v
rtl/chn_timing_bank.v ../rtl/chn_timing_bank.v
rtl/chn_timing_banks.v ../rtl/chn_timing_banks.v
rtl/chn_timing_bus.v ../rtl/chn_timing_bus.v
rtl/chn_timing_cnt.v ../rtl/chn_timing_cnt.v
formal/chn_timing_fv.sv chn_timing_fv.sv

[file files.f]
rtl/chn_timing.v
rtl/chn_timing_glob.v
rtl/chn_timing_ready.v
rtl/chn_timing_bank.v
rtl/chn_timing_banks.v
rtl/chn_timing_bus.v
rtl/chn_timing_cnt.v
