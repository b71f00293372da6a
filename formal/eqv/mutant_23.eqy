# Planted fault 23 against the unchanged scheduler, at its default parameters
[gold]
read_slang -I gold/rtl/include gold/rtl/chn_sched_pick.v gold/rtl/chn_sched_global.v gold/rtl/chn_sched.v --top chn_sched
prep -top chn_sched

[gate]
read_slang -I gate/rtl/include gate/rtl/chn_sched_pick.v gate/rtl/chn_sched_global.v gate/rtl/chn_sched.v --top chn_sched
prep -top chn_sched

[strategy sat]
use sat
depth 5
