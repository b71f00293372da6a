# No issued command breaks a programmed timing, power-state or data-bus slot rule
# Unbounded proofs by k-induction: at each rate with two banks in different bank groups and with
# both banks in one bank group, and across swaps that change the rate and the timing set
[tasks]
prove_6400 prove
prove_3200 prove
prove_1600 prove
prove_same_group prove
prove_same_group_3200 prove
prove_same_group_1600 prove
prove_swap prove
prove_swap_group prove
cover
cover_swap
cover_group_3200
cover_group_1600

[options]
prove: mode prove
prove_6400: depth 4
prove_3200: depth 4
prove_1600: depth 5
prove_same_group: depth 4
prove_same_group_3200: depth 4
prove_same_group_1600: depth 5
prove_swap: depth 4
prove_swap_group: depth 4
cover: mode cover
cover: depth 30
cover_swap: mode cover
cover_swap: depth 14
cover_group_3200: mode cover
cover_group_3200: depth 14
cover_group_1600: mode cover
cover_group_1600: depth 22

[engines]
prove_6400: smtbmc yices
prove_3200: smtbmc yices
prove_1600: smtbmc yices
prove_same_group: smtbmc yices
prove_same_group_3200: smtbmc yices
prove_same_group_1600: smtbmc yices
prove_swap: smtbmc bitwuzla
prove_swap_group: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_swap: smtbmc bitwuzla
cover_group_3200: smtbmc bitwuzla
cover_group_1600: smtbmc bitwuzla

[script]
prove_6400: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G RATE=0
prove_3200: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G RATE=1
prove_1600: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G RATE=2
prove_same_group: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G RATE=0
prove_same_group_3200: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G RATE=1
prove_same_group_1600: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G RATE=2
prove_swap: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4 -G SWAP=1
prove_swap_group: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G SWAP=1
cover: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=4
cover_swap: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G SWAP=1
cover_group_3200: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G RATE=1
cover_group_1600: read_slang -I rtl/include -f files.f formal/chn_timing_fv.sv --top chn_timing_fv -G NUM_BANKS=2 -G BANK_STEP=1 -G RATE=2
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
