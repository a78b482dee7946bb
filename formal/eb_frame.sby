# IV-03 on eb_frame with NUM_SLICES = 4: the bank read at a valid header
# holds the header's crossing, the payload words carry it, and a valid gather
# never writes the bank being framed.
# prove: unbounded, k-induction of depth 3. cover: bounded, depth 80.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 80

[engines]
smtbmc bitwuzla

[script]
read_slang -I . eb_crc16_step.v eb_frame_lane.v eb_frame.v eb_frame_formal.sv --top eb_frame_formal
prep -top eb_frame_formal

[files]
rtl/eb_defs.vh
rtl/eb_crc16_step.v
rtl/eb_frame_lane.v
rtl/eb_frame.v
formal/eb_frame_formal.sv
