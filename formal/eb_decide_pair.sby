# An even and an odd eb_decide joined by the pair link, with the input mode
# free crossing by crossing: no channel of either slice is identified twice
# inside its veto window, and in oversampled crossings the partner is
# identified exactly when the primary is, wherever its mask is clear and its
# own counter is zero.
# prove: unbounded, k-induction of depth 4. cover: bounded, depth 24.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . eb_chan_cfg.v eb_decide.v eb_decide_pair_formal.sv --top eb_decide_pair_formal
prep -top eb_decide_pair_formal

[files]
rtl/eb_defs.vh
rtl/eb_chan_cfg.v
rtl/eb_decide.v
formal/eb_decide_pair_formal.sv
