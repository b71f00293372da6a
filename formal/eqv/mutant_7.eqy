# Planted fault 7 against the unchanged command queue, at one port, 4-entry queues and two banks
# The clock gates are read as clock enables: each register behind a gate is read as a register of
# the free clock that loads at an edge only if the gate's enable was high before it, which is what
# the latch gate does. The latch's hold branch, undefined while the clock is high, is dropped from
# the enable, because the enable is sampled only at the rising edge. Both designs start from their
# own reset state (reset cycles simulated and written back as initial values), and the reset input
# stays free after it. The stage-1 read valids, the registered freshness flag with the gate and
# swap registers it is loaded from, the batch's blocked-cycle count and the next batch direction
# that stage 2 hands to stage 1 are left unmatched, and so are the other nets of stage 2 but its
# registers, whose partitions are merged into one with stage 1's registers of the batch
# direction's candidates. The flag must stay unmatched, or it becomes a free input of the
# scheduler's partition that can be high while stage 1 holds its reset values. The proof then
# knows that stage 2 uses a valid only once stage 1 has loaded it twice since reset, and that the
# blocked-cycle count is cleared before a write batch reads it. Partitions that the SAT induction
# leaves open go to PDR, an unbounded proof.
[gold]
read_slang -f gold.f --top chn_cmdq -G NUM_PORTS=1 -G RQ_DEPTH=4 -G WQ_DEPTH=4 -G NUM_BANKS=2
prep -top chn_cmdq
flatten
formalff -declockgate
opt_expr -mux_undef a:src=*chn_clock_gate.v*
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -f gate.f --top chn_cmdq -G NUM_PORTS=1 -G RQ_DEPTH=4 -G WQ_DEPTH=4 -G NUM_BANKS=2
prep -top chn_cmdq
flatten
formalff -declockgate
opt_expr -mux_undef a:src=*chn_clock_gate.v*
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[match *]
gold-nomatch *s1_rd_v*
gold-nomatch s1_fresh,u_ctrl.s1_fresh,u_ctrl.s1_fresh_q,u_ctrl.sched_en_q,u_ctrl.swap_q
gold-nomatch u_sched.batch_block_q
gold-nomatch *batch_wr_next
gold-match u_sched.*_q
gold-nomatch u_sched.*

[collect *]
join *

[partition *]
merge u_sched.*_q,u_stage1.s1_col_*,u_stage1.s1_prep_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
