# =============================================================================
# pnr_final.tcl
# Sign-off figures per corner after the final report
# =============================================================================

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Setup and hold per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 10000000 -endpoint_path_count 1 -slack_max 1e30]
    set worst ""
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        set total [expr { $total + $slack }]
      }
    }
    if { $worst eq "" } {
      error "pnr_final.tcl: no timed endpoint at corner $corner"
    }
    puts $out [format "%-10s %-4s %5s %12.2f %14.2f %8d" timing $corner $check \
      $worst $total [llength $paths]]
  }
}

# Unrouted signal nets
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out [format "%-10s %d" nets $signal_nets]
puts $out [format "%-10s %d" unrouted $unrouted]
puts $out [format "%-10s %d" opens [check_wiring]]

close $out
