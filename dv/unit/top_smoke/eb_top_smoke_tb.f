-f rtl/eb_sim.f
-f dv/sva/eb_sva.f
dv/unit/top_smoke/eb_top_smoke_tb.sv
