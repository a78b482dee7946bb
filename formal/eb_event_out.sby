# IV-02, back half, on eb_event_out with NUM_SLICES = 2 and read data free.
# prove: every descriptor pushed leaves, in push order, as its count of
# events, each with the descriptor's first number plus its place, ECR count,
# crossing, settings, set and mode in the header beats and the trailer; no trailer
# without an event taken; stream held until TREADY; room is lost only by a
# push. Unbounded, k-induction of depth 1. cover: bounded, depth 20.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . eb_comp_encoder.v eb_comp_pack.v eb_event_pack.v eb_event_out.v eb_event_out_formal.sv --top eb_event_out_formal
prep -top eb_event_out_formal

[files]
rtl/eb_defs.vh
rtl/eb_comp_encoder.v
rtl/eb_comp_pack.v
rtl/eb_event_pack.v
rtl/eb_event_out.v
formal/eb_event_out_formal.sv
