# Planted fault 26 against the unchanged read return path, at four return lines
# The read path and the return buffer are read as the PHY interface connects them, with the
# return buffer's allocation inputs left free. Both designs start from their own reset state
# (reset cycles simulated and written back as initial values), and the reset input stays
# free after it. The beat data and valid registers and the buffer's RAM write data and
# enables are left unmatched, so the proof compares the RAM contents, which the beat data
# reaches only with its valid bit. The RAM rows, which hold the unmatched registers, and the
# wide beat FIFO, enabled-slot ring and slot marking go straight to PDR, an unbounded proof.
# The other partitions are proved by SAT induction first.
[gold]
read_slang -f gold.f gold/formal/eqv/chn_rd_return_eqv.v --top chn_rd_return_eqv
prep -top chn_rd_return_eqv
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -f gate.f gold/formal/eqv/chn_rd_return_eqv.v --top chn_rd_return_eqv
prep -top chn_rd_return_eqv
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[match *]
gold-nomatch *beat_data*
gold-nomatch *beat_v*
gold-nomatch u_rrb.*wr_data*
gold-nomatch u_rrb.*take*
gold-nomatch u_rrb.*wr_en*

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
pin chn_rd_return_eqv.u_rd.fifo
pin chn_rd_return_eqv.u_rd.en_desc
pin chn_rd_return_eqv.u_rd.set_desc
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.0
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.1
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.2
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.3
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.4
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.5
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.6
pin chn_rd_return_eqv.u_rrb.g_parity.0.u_ram.g_flops.mem.7
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.0
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.1
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.2
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.3
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.4
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.5
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.6
pin chn_rd_return_eqv.u_rrb.g_parity.1.u_ram.g_flops.mem.7
use sby
engine abc pdr
