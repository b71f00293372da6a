# Planted fault 29 against the unchanged timing engine, at its default 16 banks
[gold]
read_slang -I gold/rtl/include gold/rtl/chn_timing_cnt.v gold/rtl/chn_timing_bus.v gold/rtl/chn_timing_bank.v gold/rtl/chn_timing_glob.v gold/rtl/chn_timing.v --top chn_timing
prep -top chn_timing
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/chn_timing_cnt.v gate/rtl/chn_timing_bus.v gate/rtl/chn_timing_bank.v gate/rtl/chn_timing_glob.v gate/rtl/chn_timing.v --top chn_timing
prep -top chn_timing
memory_map

# Prove the unit as one partition, which is faster than one small proof per register
[partition *]
merge *

[strategy sat]
use sat
depth 5
