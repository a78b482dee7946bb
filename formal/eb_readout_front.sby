[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D EB_FORMAL_NO_ECR_RETURN -I . eb_accept_queue.v eb_copy_engine.v eb_readout_front_formal.sv --top eb_readout_front_formal
prep -top eb_readout_front_formal

[files]
rtl/eb_defs.vh
rtl/eb_accept_queue.v
rtl/eb_copy_engine.v
formal/eb_readout_front_formal.sv
