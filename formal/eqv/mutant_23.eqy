# Planted fault 23 against the unchanged scheduler, at its default parameters
[gold]
read_slang -I gold/rtl/include gold/rtl/chn_sched.v --top chn_sched
prep -top chn_sched

[gate]
read_slang -I gate/rtl/include gate/rtl/chn_sched.v --top chn_sched
prep -top chn_sched

# Prove the unit as one partition, which is faster than one small proof per register
[partition *]
merge *

[strategy sat]
use sat
depth 5
