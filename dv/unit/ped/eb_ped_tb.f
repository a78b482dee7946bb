rtl/eb_ped.v
dv/unit/ped/eb_ped_tb.sv
