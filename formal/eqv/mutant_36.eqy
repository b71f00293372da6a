# Planted fault 36 against the unchanged burst decode stage, at its default stamp width
# The fault widens the zero padding in front of the burst length, and the sum is assigned to
# a wire of the unchanged width, so only padding bits above that width change and none reaches
# a register or output. The read port builds the stage with a stamp width of 19, the default,
# and the write port with 1; the faulted line does not involve the stamp. Both designs
# start from their own reset state (reset cycles simulated and written back as initial
# values), and the reset input stays free after it.
[gold]
read_slang -f gold.f --top chn_port_dec
prep -top chn_port_dec
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -f gate.f --top chn_port_dec
prep -top chn_port_dec
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
