+incdir+rtl/include
rtl/chn_clock_gate.v
rtl/chn_ram_1r1w.v
rtl/chn_queue_tag.v
rtl/chn_sched_pick.v
rtl/chn_queue_entries.v
rtl/chn_queue.v
rtl/chn_admit_side.v
rtl/chn_admit.v
rtl/chn_sched_stage1.v
rtl/chn_sched_global.v
rtl/chn_sched.v
rtl/chn_cmdq_ctrl.v
rtl/chn_cmdq_wdata.v
rtl/chn_cmdq.v
-f dv/models/macros.f
dv/checkers/chn_queue_chk.sv
dv/checkers/chn_sched_chk.sv
dv/cmdq/tb_cmdq_close_page.sv
