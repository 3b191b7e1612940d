# Hook of the flow's detailed-route step (POST_DETAIL_ROUTE_TCL), set by tools.mk.
# Hold is repaired on estimated wires before routing; on the extracted routes of the
# first full run 99 fast-corner endpoints then missed hold by up to 7.8 ps. Here
# laypnr repairs setup and hold on extracted parasitics, routes the changed nets again
# and undoes rounds that make things worse, then writes the router's DRC report anew
# for the routes as they stand. A failure here is printed and leaves the routes of the
# step as they were; the final report and scripts/check_pnr.py judge the result.
if { [catch {
  define_process_corner -ext_model_index 0 X
  repair_routed_timing -hold_margin 2 -extract_args [list -ext_model_file $::env(RCX_RULES)]
} message] } {
  puts "pnr_post_route.tcl: ERROR: repair_routed_timing: $message"
}
if { [catch { drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt } message] } {
  puts "pnr_post_route.tcl: ERROR: check_drc: $message"
}
