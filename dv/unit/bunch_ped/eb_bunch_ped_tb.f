rtl/eb_ram_1p.v
rtl/models/fakeram7_2048x39.v
rtl/eb_bunch_ped.v
dv/sva/eb_bunch_ped_checker.sv
dv/sva/eb_bunch_ped_cover.sv
dv/sva/eb_oversampled_cover.sv
dv/unit/bunch_ped/eb_bunch_ped_tb.sv
