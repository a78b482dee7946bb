rtl/models/fakeram7_256x256.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_2048x39.v
rtl/eb_ram_1p.v
dv/unit/ram/eb_ram_1p_case.sv
dv/unit/ram/eb_ram_1p_tb.sv
