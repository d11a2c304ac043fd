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
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks fe_clk]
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
