# Planted fault 29 against the unchanged readiness tables of the timing engine, at the shipped 16 banks
# Both builds give the timing engine 16 banks one bank address apart, which it passes on to
# the readiness tables as NUM_BANKS 16, BANK_STEP 1 and NUM_BANK_GROUPS 4. The faulted test
# of the bank-group count is then true in both designs, so each bank reads the readiness of
# bank group i / 4 in both. The rest of the timing engine is the same in both designs, so
# the tables are compared alone. Both designs start from their own reset state (reset
# cycles simulated and written back as initial values), and the reset input stays free
# after it.
[gold]
read_slang -f gold.f --top chn_timing_ready -G NUM_BANKS=16 -G BANK_STEP=1 -G NUM_BANK_GROUPS=4
prep -top chn_timing_ready
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[gate]
read_slang -f gate.f --top chn_timing_ready -G NUM_BANKS=16 -G BANK_STEP=1 -G NUM_BANK_GROUPS=4
prep -top chn_timing_ready
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
