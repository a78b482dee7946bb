+incdir+rtl
rtl/models/fakeregfile_128x64.v
rtl/eb_ram_1r1w.v
rtl/eb_tag_chain.v
rtl/eb_align_lock.v
rtl/eb_align.v
dv/sva/eb_ram_1r1w_checker.sv
dv/sva/eb_ram_bind.sv
dv/sva/eb_align_checker.sv
dv/sva/eb_align_cover.sv
dv/unit/align/eb_align_tb.sv
