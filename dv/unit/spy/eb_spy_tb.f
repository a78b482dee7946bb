+incdir+rtl
rtl/models/fakeregfile_128x64.v
rtl/eb_ram_1r1w.v
rtl/eb_tag_chain.v
rtl/eb_playback.v
rtl/eb_spy.v
dv/sva/eb_ram_1r1w_checker.sv
dv/sva/eb_ram_bind.sv
dv/sva/eb_spy_checker.sv
dv/unit/spy/eb_spy_tb.sv
