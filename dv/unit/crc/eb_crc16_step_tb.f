rtl/eb_crc16_step.v
dv/unit/crc/eb_crc16_step_tb.sv
