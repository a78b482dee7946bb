+incdir+rtl
rtl/eb_crc16_step.v
rtl/eb_sum.v
rtl/eb_frame_lane.v
rtl/eb_frame.v
dv/sva/eb_frame_checker.sv
dv/sva/eb_chip_cover.sv
dv/sva/eb_sum_checker.sv
dv/unit/frame/eb_frame_tb.sv
