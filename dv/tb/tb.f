+incdir+dv/tb
dv/tb/eb_tb_if.sv
dv/tb/eb_tb_pkg.sv
dv/tb/tb.sv
