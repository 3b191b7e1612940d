# Hook of the flow's detailed-route step (POST_DETAIL_ROUTE_TCL), set by tools.mk.
# Hold is repaired on estimated wires before routing; on the extracted routes of the
# first full run 99 fast-corner endpoints then missed hold by up to 7.8 ps. Here
# laypnr repairs setup and hold on extracted parasitics, routes the changed nets again
# and undoes rounds that make things worse, then writes the router's DRC report anew
# for the routes as they stand.
#
# Any failure here ends the step with exit 1, so the flow stops and make pnr fails.
# The old DRC report and our record are deleted first, so a report left on disk
# can only come from a check that ran after the repair. The record is written last
# and names the report's size and time, which scripts/check_pnr.py compares.
set drc_report [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
set drc_record [file join $::env(REPORTS_DIR) lrx_route_check.rpt]
file delete -force $drc_report $drc_record

proc lrx_post_route_fail { step message } {
  puts "pnr_post_route.tcl: ERROR: $step: $message"
  exit 1
}

# Repair on the routed parasitics
if { [catch {
  define_process_corner -ext_model_index 0 X
  repair_routed_timing -hold_margin 2 -extract_args [list -ext_model_file $::env(RCX_RULES)]
} message] } {
  lrx_post_route_fail repair_routed_timing $message
}

# DRC of the routes handed off
if { [catch { drt::check_drc -output_file $drc_report } message] } {
  lrx_post_route_fail check_drc $message
}
if { ![file isfile $drc_report] } {
  lrx_post_route_fail check_drc "no report $drc_report"
}

set record [open $drc_record w]
puts $record "repair done"
puts $record "drc_check done"
puts $record "drc_report [file tail $drc_report] [file size $drc_report] [file mtime $drc_report]"
close $record
puts "pnr_post_route.tcl: routes repaired and checked, record in $drc_record"
