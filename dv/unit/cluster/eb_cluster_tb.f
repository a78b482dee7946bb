+incdir+rtl
rtl/eb_cluster_column.v
rtl/eb_cluster.v
dv/sva/eb_cluster_checker.sv
dv/unit/cluster/eb_cluster_tb.sv
