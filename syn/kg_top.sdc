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
set groups [list -group [get_clocks clk]]
for {set band 0} {$band < $bands} {incr band} {
  lappend groups -group [get_clocks fe_clk_$band]
}
set_clock_groups -asynchronous {*}$groups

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
}

# the pulse output leaves on band 0's sample clock
set pps_port [get_ports -quiet pps_out]
if {[llength $pps_port] > 0} {
  set_output_delay -max [expr {$output_max * $fe_period}] -clock fe_clk_0 $pps_port
  set_output_delay -min [expr {$output_min * $fe_period}] -clock fe_clk_0 $pps_port
}

# asynchronous inputs enter through synchronizers
set_false_path -from [get_ports {rst_n fe_rst_n* time_mark}]
