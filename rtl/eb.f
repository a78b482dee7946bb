+incdir+rtl
rtl/eb_crc16_step.v
rtl/eb_ram_1p.v
rtl/eb_ram_1r1w.v
rtl/eb_ped.v
rtl/eb_fir_multiply.v
rtl/eb_fir.v
rtl/eb_axil_slave.v
rtl/eb_rate_meter.v
rtl/eb_regs.v
rtl/eb_tag_chain.v
rtl/eb_pattern.v
rtl/eb_timing_tp.v
rtl/eb_timing_accept.v
rtl/eb_timing.v
rtl/eb_align_lock.v
rtl/eb_align.v
