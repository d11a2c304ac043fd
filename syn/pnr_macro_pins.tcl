# M5 blockage over the signal pins of every macro
#
# The register-file pins are 24 nm squares on M4 at one edge, and the macro's own M4 supply
# rails begin 24 to 72 nm further in. Where an M5 track crosses a pin, the router drops an
# access via on it, and the via's 46 nm M4 enclosure comes within spacing of those rails and
# the macro's obstruction. With M5 blocked along the pin edge every pin leaves on M4, outward,
# and climbs outside the macro.
set block [ord::get_db_block]
set blocked_layer [[ord::get_db_tech] findLayer M5]
set dbu [$block getDbUnitsPerMicron]
set margin_out [expr {round(0.03 * $dbu)}]
set margin_in [expr {round(0.08 * $dbu)}]
set blocked_macros 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set outline [$inst getBBox]

  # pin shapes grouped by their span across the edge
  set columns {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set rect [odb::Rect]
        $rect init [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]
        [$inst getTransform] apply $rect
        dict lappend columns [list [$rect xMin] [$rect xMax]] [$rect yMin] [$rect yMax]
      }
    }
  }

  dict for {span ends} $columns {
    lassign $span x_min x_max
    set y_min [tcl::mathfunc::min {*}$ends]
    set y_max [tcl::mathfunc::max {*}$ends]
    if {$x_min - [$outline xMin] < [$outline xMax] - $x_max} {
      set left [expr {$x_min - $margin_out}]
      set right [expr {$x_max + $margin_in}]
    } else {
      set left [expr {$x_min - $margin_in}]
      set right [expr {$x_max + $margin_out}]
    }
    odb::dbObstruction_create $block $blocked_layer $left $y_min $right $y_max
  }
  incr blocked_macros
}

puts "M5 blocked along the signal pins of $blocked_macros macros"
