# Tool commands for the simulator, synthesis, layout and equivalence steps

SIM_EXE ?= poppy
SYN_EXE ?= gatesyn
PNR_EXE ?= laypnr
EQ_EXE ?= eqcheck

# Simulator: compile and run one testbench; $(1) file list, $(2) top, $(3) seed, $(4) plusargs.
# Run and build on one thread each, because each test holds one slot of the job pool. With spare
# cores the default threads took up to 40% more CPU time for the same result, and without
# --build-threads a test ran eight threads where it now runs two. A shared --cache folder gave
# the same logs from three writers at once but no steady saving, because the build takes about
# one and a half of the twelve CPU seconds of top_smoke_large, so none is used.
SIM_OPTS = --threads 1 --build-threads 1
SIM_RUN = $(SIM_EXE) sim $(SIM_OPTS) -f $(1) --top $(2) --seed $(3) $(4)

# Synthesis lint: latches, loops, undriven and multiply driven nets
ELAB_RUN = $(SYN_EXE) lint --top chn_dmc --rules chip --no-latches --blackbox chn_clock_gate $(1)

export SIM_EXE SYN_EXE PNR_EXE EQ_EXE

# Templates for the test runner
SIM_TEMPLATE = $(SIM_EXE) sim $(SIM_OPTS) -f {list} --top {top} --seed {seed} {args}

# Random start state, for the random_start=MODULE,... word of a test line
SIM_RANDOM_START = --two-state=random:{seed}
SIM_RANDOM_MODULE = --two-state-module {module}
