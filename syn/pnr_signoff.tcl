# sign-off figures of a finished layout, read by syn/pnr_table.py

# worst slack per corner
set handle [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
                    -sort_by_slack] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      close $handle
      error "no $check path at corner $corner"
    }
    puts $handle [format "slack %s %s %.1f" $corner $check $worst]
  }
}

# paths between two clocks, which only the delay bounds of the constraints time: the worst
# slack per corner and direction, and the worst endpoints in 6_crossing_paths.rpt
set clocks [all_clocks]
if {[llength $clocks] > 1} {
  set crossing [open $::env(REPORTS_DIR)/6_crossing.rpt w]
  set paths_file $::env(REPORTS_DIR)/6_crossing_paths.rpt
  file delete $paths_file
  foreach corner $::env(CORNERS) {
    foreach from $clocks {
      foreach to $clocks {
        if {[get_name $from] eq [get_name $to]} {
          continue
        }
        set paths [find_timing_paths -path_delay max -corner $corner -from $from -to $to \
                     -group_path_count 1 -sort_by_slack]
        if {[llength $paths] == 0} {
          close $crossing
          close $handle
          error "no timed path from [get_name $from] to [get_name $to] at corner $corner"
        }
        puts $crossing [format "crossing %s %s %s setup %.1f" $corner [get_name $from] \
                          [get_name $to] [get_property [lindex $paths 0] slack]]
        report_checks -corner $corner -from $from -to $to -group_path_count 10 \
          -format end >> $paths_file
      }
    }
  }
  close $crossing
}

# signal nets with two or more pins, and those of them that carry wires
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $handle "nets $signal_nets routed $routed_nets"

# markers of the design rule check (syn/pnr_check_drc.tcl)
if {![info exists ::check_drc_markers]} {
  close $handle
  error "no design rule check ran before the sign-off figures"
}
puts $handle "check_drc markers $::check_drc_markers"
close $handle
