# IV-02 across eb_readout with NUM_SLICES = 2, QUEUE_DEPTH = 4 and
# RUN_DEPTH = 4, RAM read data free.
# stream: TVALID, TDATA and TLAST held until TREADY; unbounded, k-induction.
# bmc: a picked accept leaves as the event of its ordinal with its own
# numbers and settings, no trailer without an accept in flight; bounded,
# depth 18, a cross-check of the wiring between the two unbounded proofs
# (eb_readout_front and eb_event_out).
# cover: a picked accept reaches its trailer within 18 cycles.
[tasks]
stream
bmc
cover

[options]
stream: mode prove
stream: depth 2
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 18
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
stream: read_slang -D EB_FORMAL_STREAM_ONLY -I . eb_ram_1r1w.sv eb_ram_1p.sv eb_pipe_mem.v eb_accept_queue.v eb_copy_engine.v eb_derand.v eb_comp_encoder.v eb_comp_pack.v eb_event_pack.v eb_event_out.v eb_readout.v eb_readout_formal.sv --top eb_readout_formal
bmc: read_slang -I . eb_ram_1r1w.sv eb_ram_1p.sv eb_pipe_mem.v eb_accept_queue.v eb_copy_engine.v eb_derand.v eb_comp_encoder.v eb_comp_pack.v eb_event_pack.v eb_event_out.v eb_readout.v eb_readout_formal.sv --top eb_readout_formal
cover: read_slang -I . eb_ram_1r1w.sv eb_ram_1p.sv eb_pipe_mem.v eb_accept_queue.v eb_copy_engine.v eb_derand.v eb_comp_encoder.v eb_comp_pack.v eb_event_pack.v eb_event_out.v eb_readout.v eb_readout_formal.sv --top eb_readout_formal
prep -top eb_readout_formal

[files]
rtl/eb_defs.vh
rtl/eb_pipe_mem.v
rtl/eb_accept_queue.v
rtl/eb_copy_engine.v
rtl/eb_derand.v
rtl/eb_comp_encoder.v
rtl/eb_comp_pack.v
rtl/eb_event_pack.v
rtl/eb_event_out.v
rtl/eb_readout.v
formal/ram/eb_ram_1r1w.sv
formal/ram/eb_ram_1p.sv
formal/eb_readout_formal.sv
