# IV-02, front half, on eb_accept_queue and eb_copy_engine with
# QUEUE_DEPTH = 4 and RUN_DEPTH = 4.
# prove: every admitted accept reaches exactly one descriptor, in accept
# order, with its own event number, ECR count and settings, a run's
# descriptor counts exactly the accepts that joined it, and every push finds
# room and is well formed. Unbounded, k-induction of depth 1.
# cover: bounded, depth 30.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . eb_accept_queue.v eb_copy_engine.v eb_readout_front_formal.sv --top eb_readout_front_formal
prep -top eb_readout_front_formal

[files]
rtl/eb_defs.vh
rtl/eb_accept_queue.v
rtl/eb_copy_engine.v
formal/eb_readout_front_formal.sv
