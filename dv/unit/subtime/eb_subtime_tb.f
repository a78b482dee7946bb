+incdir+rtl
rtl/eb_chan_cfg.v
rtl/eb_cal.v
rtl/eb_subtime.v
dv/unit/subtime/eb_subtime_tb.sv
