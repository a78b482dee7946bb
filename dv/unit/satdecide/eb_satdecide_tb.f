+incdir+rtl
rtl/eb_chan_cfg.v
rtl/eb_peak.v
rtl/eb_sat.v
rtl/eb_decide.v
rtl/eb_cal.v
dv/sva/eb_decide_checker.sv
dv/sva/eb_slice_cover.sv
dv/sva/eb_time_word_checker.sv
dv/sva/eb_oversampled_cover.sv
dv/unit/satdecide/eb_satdecide_tb.sv
