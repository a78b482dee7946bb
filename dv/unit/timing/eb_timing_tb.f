+incdir+rtl
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_256x256.v
rtl/eb_ram_1p.v
rtl/eb_pattern.v
rtl/eb_timing_tp.v
rtl/eb_timing_accept.v
rtl/eb_timing.v
dv/sva/eb_timing_checker.sv
dv/sva/eb_timing_cover.sv
dv/unit/timing/eb_timing_tb.sv
