rtl/models/fakeregfile_128x64.v
rtl/eb_ram_1r1w.v
dv/sva/eb_ram_1r1w_checker.sv
dv/sva/eb_ram_bind.sv
dv/unit/ram/eb_ram_1r1w_case.sv
dv/unit/ram/eb_ram_1r1w_tb.sv
