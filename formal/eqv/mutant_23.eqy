# Planted fault 23 against the unchanged scheduler, at its default parameters
[gold]
read_slang -f gold.f --top chn_sched
prep -top chn_sched

[gate]
read_slang -f gate.f --top chn_sched
prep -top chn_sched

[strategy sat]
use sat
depth 5
