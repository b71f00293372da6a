# Planted fault 8 against the unchanged sequencer, at its default parameters
# Both designs start from their own reset state (reset cycles simulated and written back
# as initial values), and the reset input stays free after it. The FSP register is left
# unmatched, so its two copies are compared only through the outputs they drive. The
# partition of the mode-register operand reads the state register and the initialization
# flag through their gold logic, so that the proof knows the FSP-OP write and the
# post-initialization MR16 are reached only after the initialization has cleared the
# register. Partitions that the SAT induction leaves open go to PDR, an unbounded proof.
[gold]
read_slang -I gold/rtl/include gold/rtl/chn_switch.v gold/rtl/chn_switch_chan.v gold/rtl/chn_switch_times.v --top chn_switch
prep -top chn_switch
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -I gate/rtl/include gate/rtl/chn_switch.v gate/rtl/chn_switch_chan.v gate/rtl/chn_switch_times.v --top chn_switch
prep -top chn_switch
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[match *]
gold-nomatch fsp_q

[partition *]
amend state_q step_op
amend init_mode_q step_op

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
