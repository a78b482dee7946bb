+incdir+rtl
rtl/eb_crc16_step.v
rtl/eb_ram_1p.v
rtl/eb_ram_1r1w.v
rtl/eb_ped.v
rtl/eb_fir_multiply.v
rtl/eb_fir.v
rtl/eb_axil_slave.v
rtl/eb_rate_meter.v
rtl/eb_regs_map.v
rtl/eb_regs_shadow.v
rtl/eb_regs_status.v
rtl/eb_regs_table.v
rtl/eb_regs_read.v
rtl/eb_regs.v
rtl/eb_tag_chain.v
rtl/eb_pattern.v
rtl/eb_timing_tp.v
rtl/eb_timing_accept.v
rtl/eb_timing.v
rtl/eb_align_lock.v
rtl/eb_align.v
rtl/eb_chan_cfg.v
rtl/eb_peak.v
rtl/eb_sat.v
rtl/eb_decide.v
rtl/eb_cal.v
rtl/eb_subtime.v
rtl/eb_playback.v
rtl/eb_spy.v
rtl/eb_bunch_ped.v
rtl/eb_slice.v
rtl/eb_slice_array.v
rtl/eb_sum.v
rtl/eb_cluster_column.v
rtl/eb_cluster.v
rtl/eb_frame_lane.v
rtl/eb_frame.v
rtl/eb_pipe_mem.v
rtl/eb_accept_queue.v
rtl/eb_copy_engine.v
rtl/eb_derand.v
rtl/eb_comp_encoder.v
rtl/eb_comp_pack.v
rtl/eb_event_pack.v
rtl/eb_event_out.v
rtl/eb_readout.v
rtl/eb_reset_tree.v
rtl/eb_bunch_learn.v
rtl/eb_top.v
