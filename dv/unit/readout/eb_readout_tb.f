+incdir+rtl
rtl/models/fakeram7_256x256.v
rtl/models/fakeregfile_128x64.v
rtl/eb_ram_1p.v
rtl/eb_ram_1r1w.v
rtl/eb_pipe_mem.v
rtl/eb_accept_queue.v
rtl/eb_copy_engine.v
rtl/eb_derand.v
rtl/eb_comp_encoder.v
rtl/eb_comp_pack.v
rtl/eb_event_pack.v
rtl/eb_event_out.v
rtl/eb_readout.v
dv/sva/eb_ram_1r1w_checker.sv
dv/sva/eb_ram_bind.sv
dv/sva/eb_readout_checker.sv
dv/sva/eb_readout_order_checker.sv
dv/sva/eb_comp_checker.sv
dv/sva/eb_chip_cover.sv
dv/unit/readout/eb_readout_tb.sv
