# IV-01 on eb_decide: two identifications of one channel are at least VETO+1
# crossings apart, and none falls on a masked or pre-reset crossing.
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
read_slang -I . eb_chan_cfg.v eb_decide.v eb_decide_formal.sv --top eb_decide_formal
prep -top eb_decide_formal

[files]
rtl/eb_defs.vh
rtl/eb_chan_cfg.v
rtl/eb_decide.v
formal/eb_decide_formal.sv
