+incdir+rtl
rtl/eb_comp_encoder.v
rtl/eb_comp_pack.v
dv/sva/eb_comp_checker.sv
dv/unit/comp/eb_comp_tb.sv
