# Refresh debt stays within its limit, across a switch through self-refresh
# prove_limit1 takes a limit of 1 and intervals from 96 cycles; prove_limit2 takes limits from 2
# and intervals from 48 cycles with tighter grant, wake and swap bounds. Both take a self-refresh
# room of one interval. prove_room2 takes a room of two, at limits from 1, with the settings of
# prove_limit2 and a swap bound between one and two shortest intervals.
# The debt proofs cut the interval counter and its period to free values and assume in their
# place the two tick bounds of the harness, which tick_limit1, tick_limit2 and tick_room2 prove on
# the real counter at the same settings. They also cut the MR4 timer and the activation counters,
# which only decide when an MR4 read or an RFM is wanted and which banks an ACT may not open. A
# cut register can take every value its logic can, and more, so a pass on the cut design holds
# for the real one.
[tasks]
prove_limit1
prove_limit2
prove_room2
prove_mr4_jump
tick_limit1
tick_limit2
tick_room2
cover

[options]
prove_limit1: mode prove
prove_limit2: mode prove
prove_room2: mode prove
prove_mr4_jump: mode prove
tick_limit1: mode prove
tick_limit1: depth 3
tick_limit2: mode prove
tick_limit2: depth 3
tick_room2: mode prove
tick_room2: depth 3
cover: mode cover
cover: depth 60

[engines]
prove_limit1: abc pdr
prove_limit2: abc pdr
prove_room2: abc pdr
prove_mr4_jump: abc pdr
tick_limit1: smtbmc yices
tick_limit2: smtbmc yices
tick_room2: smtbmc yices
cover: smtbmc yices

[script]
prove_limit1: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MAX=1
prove_limit2: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MIN=2 -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=4
tick_limit1: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MAX=1 -G TICK_BOUND=2
tick_limit2: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MIN=2 -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=4 -G TICK_BOUND=2
prove_room2: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=16 -G MARGIN=2
prove_mr4_jump: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G PERIOD_MIN=12 -G GRANT_MAX=10 -G WAKE_MAX=2 -G PB_MR4=1
tick_room2: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=16 -G MARGIN=2 -G TICK_BOUND=2
cover: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MIN=2 -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=4 -G TICK_BOUND=0 -G MARGIN=2
prep -top chn_refresh_fv
prove_limit1: flatten
prove_limit1: cutpoint w:dut.tick_count_q w:dut.period_q w:dut.mr4_count_q w:dut.raa_q w:dut.rfm_need_q w:dut.raa_block_q w:dut.raa_edge_q
prove_limit2: flatten
prove_limit2: cutpoint w:dut.tick_count_q w:dut.period_q w:dut.mr4_count_q w:dut.raa_q w:dut.rfm_need_q w:dut.raa_block_q w:dut.raa_edge_q
prove_room2: flatten
prove_room2: cutpoint w:dut.tick_count_q w:dut.period_q w:dut.mr4_count_q w:dut.raa_q w:dut.rfm_need_q w:dut.raa_block_q w:dut.raa_edge_q
prove_mr4_jump: flatten
prove_mr4_jump: cutpoint w:dut.tick_count_q w:dut.period_q w:dut.mr4_count_q w:dut.raa_q w:dut.rfm_need_q w:dut.raa_block_q w:dut.raa_edge_q

[files]
rtl/include/chn_defs.vh ../rtl/include/chn_defs.vh
rtl/include/chn_regs.vh ../rtl/include/chn_regs.vh
rtl/chn_refresh.v ../rtl/chn_refresh.v
formal/chn_refresh_fv.sv chn_refresh_fv.sv
