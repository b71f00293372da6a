# Bucket counts stay within the burst size and the debt bound, unbounded by induction
[tasks]
prove_small
prove_large
prove_stale
cover
cover_stale

[options]
prove_small: mode prove
prove_large: mode prove
prove_stale: mode prove
cover: mode cover
cover: depth 40
cover_stale: mode cover
cover_stale: depth 20

[engines]
prove_small: smtbmc yices
prove_large: smtbmc yices
prove_stale: smtbmc yices
cover: smtbmc yices
cover_stale: smtbmc yices

[script]
prove_small: read_slang -I rtl/include rtl/chn_regulator.v formal/chn_regulator_fv.sv --top chn_regulator_fv
prove_large: read_slang -I rtl/include rtl/chn_regulator.v formal/chn_regulator_fv.sv --top chn_regulator_fv -G RQ_DEPTH=64 -G WQ_DEPTH=32
prove_stale: read_slang -I rtl/include rtl/chn_regulator.v formal/chn_regulator_fv.sv --top chn_regulator_fv -G STALE_ENV=1
cover_stale: read_slang -I rtl/include rtl/chn_regulator.v formal/chn_regulator_fv.sv --top chn_regulator_fv -G STALE_ENV=1
cover: read_slang -I rtl/include rtl/chn_regulator.v formal/chn_regulator_fv.sv --top chn_regulator_fv
prep -top chn_regulator_fv

[files]
rtl/include/chn_defs.vh ../rtl/include/chn_defs.vh
rtl/include/chn_regs.vh ../rtl/include/chn_regs.vh
rtl/chn_regulator.v ../rtl/chn_regulator.v
formal/chn_regulator_fv.sv chn_regulator_fv.sv
