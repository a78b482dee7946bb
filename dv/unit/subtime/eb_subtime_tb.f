+incdir+rtl
rtl/eb_chan_cfg.v
rtl/eb_cal.v
rtl/eb_subtime.v
dv/sva/eb_subtime_checker.sv
dv/sva/eb_time_word_checker.sv
dv/sva/eb_oversampled_cover.sv
dv/unit/subtime/eb_subtime_tb.sv
