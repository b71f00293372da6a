# Planted fault 8 against the unchanged sequencer, at its default parameters
# Both designs start from their own reset state (reset cycles simulated and written back
# as initial values), and the reset input stays free after it. The FSP register is left
# unmatched, so its two copies are compared only through the outputs they drive. The
# partition of the mode-register operand takes in the gold logic of the state register
# (named by its next value and by its alias in the per-channel module) and of the
# initialization flag, so that the proof knows that the FSP-OP write and the
# post-initialization MR16 are reached only after the initialization has cleared the
# register. Partitions that the SAT induction leaves open go to PDR, an unbounded proof.
[gold]
read_slang -f gold.f --top chn_switch
prep -top chn_switch
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -f gate.f --top chn_switch
prep -top chn_switch
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[match *]
gold-nomatch fsp_q

[partition *]
amend u_chan.state step_op
amend state_q step_op
amend init_mode_q step_op

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
