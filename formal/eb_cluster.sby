# eb_cluster with NUM_SLICES = 8, two columns of 15 rows, so that seeds and
# windows meet across columns. The maps are free in every cycle, with
# elements of 0 to 15 or 4095 and a threshold of 0 to 14 or 4095 (see the
# harness for why).
# prove: no two neighbours are both seeds, in the rule and in the output, the
# count of each column is its number of seeds and the slots from the count on
# are zero, under one threshold committed in every cycle; unbounded,
# k-induction of depth 8.
# slots: all of the above, and every seed in the slot of its rank with its
# row, saturation and cluster ET, from reset with free commits under the
# shadow hold-off and free resets; bounded, depth 10, which checks the output
# of the first three inputs through the pipeline. cover: bounded, depth 12.
[tasks]
prove
slots
cover

[options]
prove: mode prove
prove: depth 8
slots: mode bmc
slots: depth 10
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
prove: smtbmc bitwuzla
slots: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang -D EB_FORMAL_EVERY_COMMIT -D EB_FORMAL_NO_SLOTS -I . eb_cluster_column.v eb_cluster.v eb_cluster_formal.sv --top eb_cluster_formal
slots: read_slang -I . eb_cluster_column.v eb_cluster.v eb_cluster_formal.sv --top eb_cluster_formal
cover: read_slang -I . eb_cluster_column.v eb_cluster.v eb_cluster_formal.sv --top eb_cluster_formal
prep -top eb_cluster_formal

[files]
rtl/eb_defs.vh
rtl/eb_cluster_column.v
rtl/eb_cluster.v
formal/eb_cluster_formal.sv
