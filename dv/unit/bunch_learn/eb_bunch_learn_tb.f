+incdir+rtl
rtl/models/fakeram7_256x256.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_2048x39.v
rtl/eb_ram_1p.v
rtl/eb_bunch_learn.v
dv/sva/eb_bunch_learn_checker.sv
dv/sva/eb_bunch_learn_cover.sv
dv/unit/bunch_learn/eb_bunch_learn_tb.sv
