# IV-02 on eb_accept_queue with QUEUE_DEPTH = 4 and RUN_DEPTH = 4.
# bounds: FIFO bounds and admission rules; unbounded, k-induction of depth 4.
# order_no_reuse: every admitted accept leaves once, with its own number and
# in accept order; unbounded, k-induction of depth 4, on traces where no
# accept number comes back while an accept with it waits and the ECR count
# never comes back to that of the open overflow run.
# ecr_wrap: bounded, depth 280, drives that return of the ECR count, after
# which the accept must start a run of its own. cover: bounded, depth 24.
[tasks]
bounds
order_no_reuse
ecr_wrap
cover

[options]
bounds: mode prove
bounds: depth 4
order_no_reuse: mode prove
order_no_reuse: depth 4
ecr_wrap: mode bmc
ecr_wrap: depth 280
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
bounds: read_slang -D EB_FORMAL_BOUNDS_ONLY -I . eb_accept_queue.v eb_accept_queue_formal.sv --top eb_accept_queue_formal
order_no_reuse: read_slang -D EB_FORMAL_NO_NUMBER_REUSE -I . eb_accept_queue.v eb_accept_queue_formal.sv --top eb_accept_queue_formal
ecr_wrap: read_slang -D EB_FORMAL_ECR_WRAP_CASE -D EB_FORMAL_NO_HELPERS -I . eb_accept_queue.v eb_accept_queue_formal.sv --top eb_accept_queue_formal
cover: read_slang -D EB_FORMAL_NO_HELPERS -I . eb_accept_queue.v eb_accept_queue_formal.sv --top eb_accept_queue_formal
prep -top eb_accept_queue_formal

[files]
rtl/eb_defs.vh
rtl/eb_accept_queue.v
formal/eb_accept_queue_formal.sv
