# synthesis of one top module at the slow corner; words are name=value, and lib, lef, list,
# param and dont_use may repeat; stages names a folder of inner stages for the equivalence check;
# paths and endpoints set the lengths of the two slack reports; estimate holds figures of
# set_layout_estimate as name:value words, seed the draw of synthesize
set settings [dict create lib {} lef {} list {} param {} dont_use {} threads 1 paths 20 endpoints 200 \
  estimate {} seed 0]
foreach word $argv {
  set at [string first = $word]
  if {$at < 1} {
    error "expected name=value, found '$word'"
  }
  set name [string range $word 0 [expr {$at - 1}]]
  set value [string range $word [expr {$at + 1}] end]
  if {$name in {lib lef list param dont_use estimate}} {
    dict lappend settings $name $value
  } else {
    dict set settings $name $value
  }
}
foreach name {top sdc out} {
  if {![dict exists $settings $name]} {
    error "missing $name="
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# file lists: sources, +incdir+, -F relative to the list, -f relative to the current folder
proc read_file_list {path} {
  global sources includes
  set base [file dirname $path]
  set handle [open $path]
  set text [read $handle]
  close $handle
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[string match +incdir+* $line]} {
      foreach folder [split [string range $line 8 end] +] {
        if {$folder ne ""} {
          lappend includes [file normalize [file join $base $folder]]
        }
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> list]} {
      read_file_list [file join $base $list]
    } elseif {[regexp {^-f\s+(\S+)$} $line -> list]} {
      read_file_list $list
    } else {
      lappend sources [file normalize [file join $base $line]]
    }
  }
}

set sources {}
set includes {}
foreach list [dict get $settings list] {
  read_file_list $list
}

# every source and include file that the run reads is copied as it is read, under its path
# below root, for the hash beside the figures
set root [file normalize [expr {[dict exists $settings root] ? [dict get $settings root] : "."}]]
set read_files $sources
foreach folder $includes {
  lappend read_files {*}[lsort [glob -nocomplain -directory $folder *.vh *.svh]]
}
file delete -force $out/sources
set handle [open $out/sources.txt w]
foreach path $read_files {
  set name [string range $path [expr {[string length $root] + 1}] end]
  if {[string first $root/ $path] != 0} {
    error "source $path lies outside $root"
  }
  file mkdir [file dirname $out/sources/$name]
  file copy -force $path $out/sources/$name
  puts $handle $name
}
close $handle

# libraries: standard cells first, as the first sets the units, macros last
set_thread_count [dict get $settings threads]
foreach library [dict get $settings lib] {
  read_liberty $library
}
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}
foreach lef [dict get $settings lef] {
  read_lef $lef
}
set figures {}
foreach figure [dict get $settings estimate] {
  lappend figures {*}[split $figure :]
}
if {[llength $figures] > 0} {
  set_layout_estimate -figures $figures
}

# design
set_design_rules -same_polarity
set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach parameter [dict get $settings param] {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources
link_design
read_sdc [dict get $settings sdc]
set synthesize_options [list -seed [dict get $settings seed]]
if {[dict exists $settings stages]} {
  lappend synthesize_options -stages [dict get $settings stages]
}
synthesize {*}$synthesize_options

# reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_checks -path_count [dict get $settings paths] > $out/paths.rpt
report_checks -path_count [dict get $settings endpoints] -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types > $out/design_rules.rpt

# one line of figures for the summary table
set cells [get_cells *]
set macros 0
foreach cell $cells {
  if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
    incr macros
  }
}
set registers [expr {[llength [all_registers -cells]] - $macros}]
set handle [open $out/figures.txt w]
set estimate [join [dict get $settings estimate] ,]
if {$estimate eq ""} {
  set estimate default
}
puts $handle [format "top=%s cells=%d registers=%d macros=%d wns_ps=%.1f tns_ps=%.1f seed=%s estimate=%s" \
  $top [llength $cells] $registers $macros [worst_slack -max] [total_negative_slack -max] \
  [dict get $settings seed] $estimate]
close $handle
