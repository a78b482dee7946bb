dv/sva/eb_ram_1r1w_checker.sv
dv/sva/eb_ram_bind.sv
