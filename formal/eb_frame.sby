# IV-03 on eb_frame with NUM_SLICES = 4: the bank read at a valid header
# holds the header's crossing, the payload words carry it, and a valid gather
# never writes the bank being framed.
# objects: the object lanes carry the tower lanes' header and, in payload
# words 1 to 13, the object column held for the header's crossing, with bit 3
# as on the jet lane. The tower lanes are left to prove, whose induction takes
# minutes, and helpers on the word and shift registers of the object and jet
# lanes close it; unbounded, k-induction of depth 2.
# prove: unbounded, k-induction of depth 3. cover: bounded, depth 80.
[tasks]
prove
objects
cover

[options]
prove: mode prove
prove: depth 3
objects: mode prove
objects: depth 2
cover: mode cover
cover: depth 80
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . eb_crc16_step.v eb_frame_lane.v eb_frame.v eb_frame_formal.sv --top eb_frame_formal
objects: read_slang -D EB_FORMAL_OBJECTS -D EB_FORMAL_NO_TOWERS -I . eb_crc16_step.v eb_frame_lane.v eb_frame.v eb_frame_formal.sv --top eb_frame_formal
cover: read_slang -D EB_FORMAL_OBJECTS -I . eb_crc16_step.v eb_frame_lane.v eb_frame.v eb_frame_formal.sv --top eb_frame_formal
prep -top eb_frame_formal

[files]
rtl/eb_defs.vh
rtl/eb_crc16_step.v
rtl/eb_frame_lane.v
rtl/eb_frame.v
formal/eb_frame_formal.sv
