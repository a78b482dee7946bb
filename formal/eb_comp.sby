# Compression encoder and packer, joined as the integrator joins them
# (advance = !hold), with free records, free flush, free TREADY and a free
# beat_room, assumed to promise TREADY in the cycle after it.
# pack: the packer with free codes; every bit of every code taken is sent
# once, in order, short beats only under a flush and padded with zeros, a
# flush sends every bit left, the buffer never holds over 204 bits, hold is
# high exactly when over 64 wait, or over 128 after beat_room, a beat leaves
# whenever hold is low with over 64 waiting, beats hold until TREADY;
# unbounded, k-induction of depth 2.
# handoff: the encoder in place of the free codes, its codes assumed well
# formed (see codes); all of the above, and every record leaves the encoder
# STAGES advances after it entered, its code held while hold is high, busy
# high while a record is inside; unbounded, k-induction of depth 2.
# codes: the same without that assumption, each code 17 to 140 bits long
# with zeros past its length; bounded, depth 11, the first record through
# the nine stages.
# cover: two records through the encoder and the packer holding with
# TREADY low; bounded, depth 14.
[tasks]
pack
handoff
codes
cover

[options]
pack: mode prove
pack: depth 2
handoff: mode prove
handoff: depth 2
codes: mode bmc
codes: depth 11
cover: mode cover
cover: depth 14
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
pack: read_slang -D EB_FORMAL_FREE_CODES -I . eb_comp_pack.v eb_comp_formal.sv --top eb_comp_formal
handoff: read_slang -D EB_FORMAL_ASSUME_CODES -I . eb_comp_encoder.v eb_comp_pack.v eb_comp_formal.sv --top eb_comp_formal
codes: read_slang -I . eb_comp_encoder.v eb_comp_pack.v eb_comp_formal.sv --top eb_comp_formal
cover: read_slang -I . eb_comp_encoder.v eb_comp_pack.v eb_comp_formal.sv --top eb_comp_formal
prep -top eb_comp_formal

[files]
rtl/eb_defs.vh
rtl/eb_comp_encoder.v
rtl/eb_comp_pack.v
formal/eb_comp_formal.sv
