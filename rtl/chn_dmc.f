+incdir+rtl/include
rtl/chn_reset_sync.v
rtl/chn_sync.v
rtl/chn_clock_gate.v
rtl/chn_ram_1r1w.v
rtl/chn_apb_bridge.v
rtl/chn_regfile_prof.v
rtl/chn_regfile_cnt.v
rtl/chn_regfile_cfg.v
rtl/chn_regfile.v
rtl/chn_regulator.v
rtl/chn_governor.v
rtl/chn_port_skid.v
rtl/chn_port_fifo.v
rtl/chn_addr_map.v
rtl/chn_port_dec.v
rtl/chn_port_rd.v
rtl/chn_rob.v
rtl/chn_port_wr.v
rtl/chn_port.v
rtl/chn_return_xbar.v
rtl/chn_port_array.v
rtl/chn_queue_tag.v
rtl/chn_queue_entries.v
rtl/chn_sched_pick.v
rtl/chn_queue.v
rtl/chn_admit_side.v
rtl/chn_admit.v
rtl/chn_sched_stage1.v
rtl/chn_sched_global.v
rtl/chn_sched.v
rtl/chn_cmdq_ctrl.v
rtl/chn_cmdq_wdata.v
rtl/chn_cmdq.v
rtl/chn_timing_cnt.v
rtl/chn_timing_bus.v
rtl/chn_timing_bank.v
rtl/chn_timing_banks.v
rtl/chn_timing_glob.v
rtl/chn_timing_ready.v
rtl/chn_timing.v
rtl/chn_rrb.v
rtl/chn_phy_wr.v
rtl/chn_phy_rd.v
rtl/chn_phy_upd.v
rtl/chn_phy_if.v
rtl/chn_refresh.v
rtl/chn_power.v
rtl/chn_switch_chan.v
rtl/chn_switch_times.v
rtl/chn_switch.v
rtl/chn_channel.v
rtl/chn_dmc.v
