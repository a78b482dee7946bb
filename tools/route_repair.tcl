# Timing repair on the extracted wires of the detailed route, sourced by the
# flow as POST_DETAIL_ROUTE_TCL

define_process_corner -ext_model_index 0 X
repair_routed_timing \
  -hold_margin $::env(ROUTED_HOLD_SLACK_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

# The router's report is that of the first route, so we check the repaired
# route again into the same file, which the layout check reads.
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
