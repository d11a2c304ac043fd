# design rule check of the finished layout, routing blockages included
#
# This runs before the final report deletes the routing blockages, so spacing faults between
# a blockage and the power grid are counted with the rest. syn/pnr_signoff.tcl puts the
# marker count into the sign-off figures.
set drc_report $::env(REPORTS_DIR)/6_check_drc.rpt
file delete -force $drc_report
drt::check_drc -output_file $drc_report
if {![file exists $drc_report]} {
  error "design rule check wrote no report $drc_report"
}

set handle [open $drc_report r]
set markers 0
while {[gets $handle line] >= 0} {
  if {[string match "violation type*" $line]} {
    incr markers
  }
}
close $handle
set ::check_drc_markers $markers
puts "design rule check: $markers markers"
