rtl/eb_ped.v
dv/sva/eb_slice_cover.sv
dv/unit/ped/eb_ped_tb.sv
