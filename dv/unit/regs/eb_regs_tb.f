rtl/eb_axil_slave.v
rtl/eb_rate_meter.v
rtl/eb_regs_map.v
rtl/eb_regs_shadow.v
rtl/eb_regs_status.v
rtl/eb_regs_table.v
rtl/eb_regs_read.v
rtl/eb_regs.v
dv/sva/eb_regs_checker.sv
dv/sva/eb_chip_cover.sv
dv/unit/regs/eb_regs_tb.sv
