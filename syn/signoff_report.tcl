# Figures for scripts/check_pnr.py, written after the final report with the
# extracted parasitics: worst setup and hold slack per corner, ports without a
# delay, and signal nets that have pins to join but no wire.
set lrx_report [file join $::env(REPORTS_DIR) lrx_signoff.rpt]
set fh [open $lrx_report w]

foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $fh "slack $corner $side none"
    } else {
      set worst [get_property [lindex $paths 0] slack]
      foreach path $paths {
        set slack [get_property $path slack]
        if { $slack < $worst } { set worst $slack }
      }
      puts $fh "slack $corner $side $worst"
    }
  }
}

# Ports that lack a min or max delay, and untimed endpoints; constants and the
# clock are skipped by the check, which prints nothing when all is timed
puts $fh "check_setup begin"
close $fh
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $lrx_report
set fh [open $lrx_report a]
puts $fh "check_setup end"
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] } { continue }
  set type [$net getSigType]
  if { $type == "POWER" || $type == "GROUND" } { continue }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } { continue }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 20 } { puts $fh "unrouted_net [$net getName]" }
  }
}
puts $fh "signal_nets $signal_nets"
puts $fh "unrouted_nets $unrouted"
puts $fh "instances [llength [$block getInsts]]"
close $fh
puts "lrx_top: sign-off figures in $lrx_report"
