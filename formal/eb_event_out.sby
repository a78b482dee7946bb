[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -I . eb_event_pack.v eb_event_out.v eb_event_out_formal.sv --top eb_event_out_formal
prep -top eb_event_out_formal

[files]
rtl/eb_defs.vh
rtl/eb_event_pack.v
rtl/eb_event_out.v
formal/eb_event_out_formal.sv
