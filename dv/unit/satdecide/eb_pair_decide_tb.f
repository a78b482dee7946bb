+incdir+rtl
rtl/eb_chan_cfg.v
rtl/eb_decide.v
dv/sva/eb_decide_checker.sv
dv/sva/eb_oversampled_cover.sv
dv/unit/satdecide/eb_pair_decide_tb.sv
