+define+EB_SVA_PORTS_OPEN=eb_top.ports_open
+define+EB_SVA_LEARN_ENGINE=1'b1
dv/sva/eb_ram_1r1w_checker.sv
dv/sva/eb_ram_bind.sv
dv/sva/eb_reset_tree_checker.sv
dv/sva/eb_timing_checker.sv
dv/sva/eb_align_checker.sv
dv/sva/eb_fir_checker.sv
dv/sva/eb_regs_checker.sv
dv/sva/eb_frame_checker.sv
dv/sva/eb_readout_checker.sv
dv/sva/eb_spy_checker.sv
dv/sva/eb_bunch_learn_checker.sv
dv/sva/eb_bunch_ped_checker.sv
dv/sva/eb_decide_checker.sv
dv/sva/eb_subtime_checker.sv
dv/sva/eb_time_word_checker.sv
dv/sva/eb_sum_checker.sv
dv/sva/eb_cluster_checker.sv
dv/sva/eb_invariants_checker.sv
dv/sva/eb_readout_order_checker.sv
dv/sva/eb_comp_checker.sv
dv/sva/eb_align_cover.sv
dv/sva/eb_timing_cover.sv
dv/sva/eb_slice_cover.sv
dv/sva/eb_chip_cover.sv
dv/sva/eb_bunch_ped_cover.sv
dv/sva/eb_bunch_learn_cover.sv
dv/sva/eb_oversampled_cover.sv
dv/sva/eb_cluster_cover.sv
