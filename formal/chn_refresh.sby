# Refresh debt stays within its limit, across a switch through self-refresh
# prove_limit1 takes a limit of 1 and intervals from 96 cycles; prove_limit2 takes limits from 2
# and intervals from 48 cycles with tighter grant, wake and swap bounds
[tasks]
prove_limit1
prove_limit2
cover

[options]
prove_limit1: mode prove
prove_limit2: mode prove
cover: mode cover
cover: depth 60

[engines]
prove_limit1: abc pdr
prove_limit2: abc pdr
cover: smtbmc yices

[script]
prove_limit1: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MAX=1
prove_limit2: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MIN=2 -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=4
cover: read_slang -I rtl/include rtl/chn_refresh.v formal/chn_refresh_fv.sv --top chn_refresh_fv -G LIMIT_MIN=2 -G PERIOD_MIN=12 -G GRANT_MAX=2 -G WAKE_MAX=2 -G SWAP_MAX=4
prep -top chn_refresh_fv

[files]
rtl/include/chn_defs.vh ../rtl/include/chn_defs.vh
rtl/include/chn_regs.vh ../rtl/include/chn_regs.vh
rtl/chn_refresh.v ../rtl/chn_refresh.v
formal/chn_refresh_fv.sv chn_refresh_fv.sv
