# Planted fault 31 against the unchanged sequencer, at its default parameters
# Both designs start from their own reset state (reset cycles simulated and written back
# as initial values), and the reset input stays free after it. The margin count and the
# end-of-margin flag are left unmatched, and the partitions of the state register, the
# margin and the debt threshold, which read them, are merged into one, so that the proof
# knows the margin state is entered only from the load that clears the count. The merged
# partition goes straight to PDR, an unbounded proof, without X tracking, because every
# register of the sequencer has a reset value. Partitions that the SAT induction leaves open
# go to PDR as well.
[gold]
read_slang -I gold/rtl/include gold/rtl/chn_switch.v --top chn_switch
prep -top chn_switch
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -I gate/rtl/include gate/rtl/chn_switch.v --top chn_switch
prep -top chn_switch
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[match *]
gold-nomatch margin_rem_q
gold-nomatch margin_end

[partition *]
merge state_q,margin_q,debt_thr_q

[strategy sat]
use sat
depth 5

[strategy pdr]
pin chn_switch.state_q
use sby
engine abc pdr
xprop off
