+incdir+rtl
rtl/eb_crc16_step.v
rtl/eb_ram_1p.v
rtl/eb_ram_1r1w.v
rtl/eb_ped.v
rtl/eb_fir_multiply.v
rtl/eb_fir.v
