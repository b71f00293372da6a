# Queue swap neither loses nor duplicates an entry (4-entry queues, two banks)
# Unbounded proofs by k-induction, with two ports and with one port, for every scheduler and
# port setting held after reset
[tasks]
prove two_ports
prove_one_port
cover

[options]
prove: mode prove
prove: depth 7
prove_one_port: mode prove
prove_one_port: depth 7
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
prove_one_port: smtbmc bitwuzla
cover: smtbmc yices

[script]
two_ports: read_slang -I rtl/include -I dv/cmdq -f files.f formal/chn_cmdq_fv.sv --top chn_cmdq_fv -G FIXED_CFG=0
prove_one_port: read_slang -I rtl/include -I dv/cmdq -f files.f formal/chn_cmdq_fv.sv --top chn_cmdq_fv -G NUM_PORTS=1 -G FIXED_CFG=0
cover: read_slang -I rtl/include -I dv/cmdq -f files.f formal/chn_cmdq_fv.sv --top chn_cmdq_fv
prep -top chn_cmdq_fv
# Read each register behind a clock gate as one of the free clock that loads only where the
# gate's enable was high before the edge, which is what the latch gate does
flatten
formalff -declockgate
opt_expr -mux_undef a:src=*chn_clock_gate.v*
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include/chn_defs.vh ../rtl/include/chn_defs.vh
rtl/include/chn_regs.vh ../rtl/include/chn_regs.vh
rtl/chn_cmdq_ctrl.v ../rtl/chn_cmdq_ctrl.v
rtl/chn_cmdq_wdata.v ../rtl/chn_cmdq_wdata.v
rtl/chn_cmdq.v ../rtl/chn_cmdq.v
rtl/chn_admit_side.v ../rtl/chn_admit_side.v
rtl/chn_admit.v ../rtl/chn_admit.v
rtl/chn_queue.v ../rtl/chn_queue.v
rtl/chn_queue_tag.v ../rtl/chn_queue_tag.v
rtl/chn_queue_entries.v ../rtl/chn_queue_entries.v
rtl/chn_sched_global.v ../rtl/chn_sched_global.v
rtl/chn_sched.v ../rtl/chn_sched.v
rtl/chn_sched_pick.v ../rtl/chn_sched_pick.v
rtl/chn_sched_stage1.v ../rtl/chn_sched_stage1.v
rtl/chn_clock_gate.v ../rtl/chn_clock_gate.v
formal/chn_ram_1r1w_stub.v chn_ram_1r1w_stub.v
formal/chn_cmdq_fv.sv chn_cmdq_fv.sv
dv/cmdq/cmdq_dut.svh ../dv/cmdq/cmdq_dut.svh

[file files.f]
rtl/chn_cmdq_ctrl.v
rtl/chn_cmdq_wdata.v
rtl/chn_cmdq.v
rtl/chn_admit_side.v
rtl/chn_admit.v
rtl/chn_queue.v
rtl/chn_queue_tag.v
rtl/chn_queue_entries.v
rtl/chn_sched_global.v
rtl/chn_sched.v
rtl/chn_sched_pick.v
rtl/chn_sched_stage1.v
rtl/chn_clock_gate.v
formal/chn_ram_1r1w_stub.v
