# Tool commands for the simulator, synthesis, layout and equivalence steps

SIM_EXE ?= poppy
SYN_EXE ?= gatesyn
PNR_EXE ?= laypnr
EQ_EXE ?= eqcheck

# Simulator: compile and run one testbench; $(1) file list, $(2) top, $(3) seed, $(4) plusargs.
# Each test holds one slot of the job pool, so it must run on one thread. With --threads 1 and
# --build-threads 1 a second thread stays busy beside the simulation for the whole run, so one
# slot took two cores and top_smoke_large rose from 8.4 to 10 CPU seconds. --build-threads 0
# keeps the build and the run on the calling thread.
SIM_OPTS = --threads 1 --build-threads 0
SIM_RUN = $(SIM_EXE) sim $(SIM_OPTS) -f $(1) --top $(2) --seed $(3) $(4)

# Synthesis lint: latches, loops, undriven and multiply driven nets
ELAB_RUN = $(SYN_EXE) lint --top chn_dmc --rules chip --no-latches --blackbox chn_clock_gate $(1)

export SIM_EXE SYN_EXE PNR_EXE EQ_EXE

# Templates for the test runner. The build folder {cache} keeps one build per file list, top,
# parameters and options, and a test whose sources and options match one there runs from it
# (1.3 CPU seconds of the large testbench's build saved per test). The seed and plusargs are not
# part of the build. A changed source, even a comment, is built again in place, so sources that
# differ (a planted fault) must not share a folder.
SIM_TEMPLATE = $(SIM_EXE) sim $(SIM_OPTS) --cache {cache} -f {list} --top {top} --seed {seed} {args}

# Random start state, for the random_start=MODULE,... word of a test line
SIM_RANDOM_START = --two-state=random:{seed}
SIM_RANDOM_MODULE = --two-state-module {module}
