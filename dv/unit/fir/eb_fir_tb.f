rtl/eb_fir_multiply.v
rtl/eb_fir.v
dv/sva/eb_fir_checker.sv
dv/sva/eb_slice_cover.sv
dv/unit/fir/eb_fir_tb.sv
