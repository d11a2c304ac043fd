# core clock 450.12 MHz; the front-end band also has its 40.92 MHz sample clock, asynchronous
# to the core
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

set fe_clock_ports [get_ports -quiet fe_clk]
if {[llength $fe_clock_ports] > 0} {
  create_clock -name fe_clk -period $fe_period $fe_clock_ports
  set_clock_uncertainty -setup 50 [get_clocks fe_clk]
  set_clock_uncertainty -hold 10 [get_clocks fe_clk]
}

# sample port on the sample clock, every other port on the core clock
set core_inputs {}
set fe_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[string match fe_* [get_full_name $port]]} {
    lappend fe_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs {}
set fe_outputs {}
foreach port [all_outputs] {
  if {[string match fe_* [get_full_name $port]] || [get_full_name $port] eq "pps_out"} {
    lappend fe_outputs $port
  } else {
    lappend core_outputs $port
  }
}

set_input_delay -max [expr {$input_max * $core_period}] -clock clk $core_inputs
set_input_delay -min [expr {$input_min * $core_period}] -clock clk $core_inputs
set_output_delay -max [expr {$output_max * $core_period}] -clock clk $core_outputs
set_output_delay -min [expr {$output_min * $core_period}] -clock clk $core_outputs

if {[llength $fe_inputs] > 0} {
  set_input_delay -max [expr {$input_max * $fe_period}] -clock fe_clk $fe_inputs
  set_input_delay -min [expr {$input_min * $fe_period}] -clock fe_clk $fe_inputs
}
if {[llength $fe_outputs] > 0} {
  set_output_delay -max [expr {$output_max * $fe_period}] -clock fe_clk $fe_outputs
  set_output_delay -min [expr {$output_min * $fe_period}] -clock fe_clk $fe_outputs
}

# the sample-side reset and the time mark are asynchronous and enter through synchronizers
set fe_reset [get_ports -quiet fe_rst_n]
if {[llength $fe_reset] > 0} {
  set_false_path -from $fe_reset
}
set mark_port [get_ports -quiet time_mark]
if {[llength $mark_port] > 0 && [llength $fe_clock_ports] > 0} {
  set_false_path -from $mark_port
}

# crossings between the core and sample clocks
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

if {[llength $fe_clock_ports] > 0} {
  # The bounds hold the data path alone, since the two clock trees have no fixed phase. The
  # unit is built as band 0, whose pulse logic holds three of the handshakes.
  set fe_registers [all_registers -clock [get_clocks fe_clk] -cells]
  set fe_senders {}
  set fe_takers {}

  # an entry is read two core cycles after its pointer step, so it gets one core period
  set cells [crossing_cells u_fifo.mem_q*]
  set_max_delay -ignore_clock_latency $core_period -from $cells -to [get_clocks clk]
  lappend fe_senders {*}$cells

  # pointer bits get the smaller period, so their skew stays under one pointer step
  set cells [crossing_cells u_fifo.wr_gray_q*]
  set_max_delay -ignore_clock_latency $core_period -from $cells -to [get_clocks clk]
  lappend fe_senders {*}$cells
  set cells [crossing_cells u_fifo.g_sync*.u_rd_to_wr.sync_q*]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to $cells
  lappend fe_takers {*}$cells

  # a word is taken two destination cycles after its request, so it gets one destination period
  foreach pattern {g_pps.u_pps.u_report_sync.hold_q* g_pps.u_pps.u_mark_xfer.hold_q*} {
    set cells [crossing_cells $pattern]
    set_max_delay -ignore_clock_latency $core_period -from $cells -to [get_clocks clk]
    lappend fe_senders {*}$cells
  }
  foreach pattern {u_gain_sync.dst_data* g_pps.u_pps.u_hand_sync.dst_data*} {
    set cells [crossing_cells $pattern]
    set_max_delay -ignore_clock_latency $fe_period -from [get_clocks clk] -to $cells
    lappend fe_takers {*}$cells
  }

  # every other path between the clocks is cut, and no crossing has a hold check
  set_false_path -from [concat [cells_except $fe_registers $fe_senders] $fe_inputs] \
    -to [get_clocks clk]
  set_false_path -from [get_clocks clk] \
    -to [concat [cells_except $fe_registers $fe_takers] $fe_outputs]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks fe_clk]
  set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks clk]
}
