# Sequencer split against the sequencer before it, at the small build's one channel
# The split moved the exit and refresh times and the handshake watch into their own module.
# Both designs start from their own reset state (reset cycles simulated and written back as
# initial values), and the reset input stays free after it. The moved registers are matched
# with their new names. The active set's refresh times load on the swap output after the split
# and on the sequencer's state before it, so their partitions take in the gold logic of the swap
# output.
[gold]
read_slang -f gold.f --top chn_switch -G NUM_CH=1
prep -top chn_switch
flatten
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -f gate.f --top chn_switch -G NUM_CH=1
prep -top chn_switch
flatten
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[match chn_switch]
gold-match /(tp_[a-z]*_q|act_rfc[a-z]*_q|hs_low_q|hs_timer_q|hs_timeout_q)/ u_times.\1

[partition *]
amend sw_swap act_rfc*_q

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
