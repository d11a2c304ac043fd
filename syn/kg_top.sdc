# core clock 450.12 MHz; one 40.92 MHz sample clock per band, asynchronous to the core and to
# each other
set core_period 2222
set fe_period 24438
set input_max 0.30
set input_min 0.05
set output_max 0.30
set output_min 0.05

create_clock -name clk -period $core_period [get_ports clk]
# jitter counts against setup only, so hold keeps a small margin for skew
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set bands 0
while {[llength [get_ports -quiet "fe_clk\[$bands\]"]] > 0} {
  create_clock -name fe_clk_$bands -period $fe_period [get_ports "fe_clk\[$bands\]"]
  set_clock_uncertainty -setup 50 [get_clocks fe_clk_$bands]
  set_clock_uncertainty -hold 10 [get_clocks fe_clk_$bands]
  incr bands
}
# the sample clocks are asynchronous to each other; paths between the core and each band are
# cut or bounded below
if {$bands > 1} {
  set groups {}
  for {set band 0} {$band < $bands} {incr band} {
    lappend groups -group [get_clocks fe_clk_$band]
  }
  set_clock_groups -asynchronous {*}$groups
}

# core ports
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![string match fe_* [get_full_name $port]]} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {![string match fe_* $name] && $name ne "pps_out"} {
    lappend core_outputs $port
  }
}
set_input_delay -max [expr {$input_max * $core_period}] -clock clk $core_inputs
set_input_delay -min [expr {$input_min * $core_period}] -clock clk $core_inputs
set_output_delay -max [expr {$output_max * $core_period}] -clock clk $core_outputs
set_output_delay -min [expr {$output_min * $core_period}] -clock clk $core_outputs

# sample ports: band b owns bit b of the one-bit vectors and its slice of the code and gain words
proc bus_width {name} {
  set width 0
  while {[llength [get_ports -quiet "$name\[$width\]"]] > 0} {
    incr width
  }
  return $width
}
set code_width [expr {[bus_width fe_i] / $bands}]
set gain_width [expr {[bus_width fe_gain] / $bands}]
set band_ports [dict create]
for {set band 0} {$band < $bands} {incr band} {
  set inputs [get_ports "fe_valid\[$band\] fe_rst_n\[$band\]"]
  set outputs {}
  for {set bit 0} {$bit < $code_width} {incr bit} {
    set index [expr {$band * $code_width + $bit}]
    lappend inputs {*}[get_ports "fe_i\[$index\] fe_q\[$index\]"]
  }
  for {set bit 0} {$bit < $gain_width} {incr bit} {
    lappend outputs {*}[get_ports "fe_gain\[[expr {$band * $gain_width + $bit}]\]"]
  }
  set_input_delay -max [expr {$input_max * $fe_period}] -clock fe_clk_$band $inputs
  set_input_delay -min [expr {$input_min * $fe_period}] -clock fe_clk_$band $inputs
  set_output_delay -max [expr {$output_max * $fe_period}] -clock fe_clk_$band $outputs
  set_output_delay -min [expr {$output_min * $fe_period}] -clock fe_clk_$band $outputs
  dict set band_ports $band inputs $inputs
  dict set band_ports $band outputs $outputs
}

# the pulse output leaves on band 0's sample clock
set pps_port [get_ports -quiet pps_out]
if {[llength $pps_port] > 0} {
  set_output_delay -max [expr {$output_max * $fe_period}] -clock fe_clk_0 $pps_port
  set_output_delay -min [expr {$output_min * $fe_period}] -clock fe_clk_0 $pps_port
  dict set band_ports 0 outputs [concat [dict get $band_ports 0 outputs] $pps_port]
}

# asynchronous inputs enter through synchronizers
set_false_path -from [get_ports {rst_n fe_rst_n* time_mark}]

# crossings between the core and each band's sample clock
proc crossing_cells {pattern} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    error "no crossing cell matches $pattern"
  }
  return $cells
}

proc cells_except {cells excluded} {
  set names [dict create]
  foreach cell $excluded {
    dict set names [get_full_name $cell] 1
  }
  set kept {}
  foreach cell $cells {
    if {![dict exists $names [get_full_name $cell]]} {
      lappend kept $cell
    }
  }
  return $kept
}

# The bounds hold the data path alone, since the clock trees have no fixed phase. Names are
# those of the flat netlist, and the pulse logic with three of the handshakes is band 0's.
for {set band 0} {$band < $bands} {incr band} {
  set fe_clock [get_clocks fe_clk_$band]
  set prefix "g_band?$band?.u_fe."
  set fe_registers [all_registers -clock $fe_clock -cells]
  set fe_senders {}
  set fe_takers {}

  # an entry is read two core cycles after its pointer step, so it gets one core period
  set cells [crossing_cells ${prefix}u_fifo.mem_q*]
  set_max_delay -ignore_clock_latency $core_period -from $cells -to [get_clocks clk]
  lappend fe_senders {*}$cells

  # pointer bits get the smaller period, so their skew stays under one pointer step
  set cells [crossing_cells ${prefix}u_fifo.wr_gray_q*]
  set_max_delay -ignore_clock_latency $core_period -from $cells -to [get_clocks clk]
  lappend fe_senders {*}$cells
  set cells [crossing_cells ${prefix}u_fifo.g_sync*.u_rd_to_wr.sync_q*]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to $cells
  lappend fe_takers {*}$cells

  # a word is taken two destination cycles after its request, so it gets one destination period
  set to_core {}
  set to_band [list ${prefix}u_gain_sync.dst_data*]
  if {$band == 0} {
    lappend to_core ${prefix}g_pps.u_pps.u_report_sync.hold_q* \
      ${prefix}g_pps.u_pps.u_mark_xfer.hold_q*
    lappend to_band ${prefix}g_pps.u_pps.u_hand_sync.dst_data*
  }
  foreach pattern $to_core {
    set cells [crossing_cells $pattern]
    set_max_delay -ignore_clock_latency $core_period -from $cells -to [get_clocks clk]
    lappend fe_senders {*}$cells
  }
  foreach pattern $to_band {
    set cells [crossing_cells $pattern]
    set_max_delay -ignore_clock_latency $fe_period -from [get_clocks clk] -to $cells
    lappend fe_takers {*}$cells
  }

  # every other path between the clocks is cut, and no crossing has a hold check
  set_false_path -from [concat [cells_except $fe_registers $fe_senders] \
                          [dict get $band_ports $band inputs]] -to [get_clocks clk]
  set_false_path -from [get_clocks clk] -to [concat [cells_except $fe_registers $fe_takers] \
                                               [dict get $band_ports $band outputs]]
  set_false_path -hold -from [get_clocks clk] -to $fe_clock
  set_false_path -hold -from $fe_clock -to [get_clocks clk]
}
