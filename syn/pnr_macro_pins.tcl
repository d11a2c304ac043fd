# M5 blockage over the signal pins of every macro
#
# The register-file pins are 24 nm squares on M4 at one edge, and the macro's own M4 supply
# rails begin 24 to 72 nm further in. Where an M5 track crosses a pin, the router drops an
# access via on it, and the via's 46 nm M4 enclosure comes within spacing of those rails and
# the macro's obstruction. With M5 blocked along the pin edge every pin leaves on M4, outward,
# and climbs outside the macro.
#
# The blockage keeps the wide-metal spacing from every M5 shape of the power grid. A stripe
# can cross a macro's pin edge or pass within that spacing of it, and a blockage drawn up to
# the stripe is a spacing fault for the design rule check. Where the grid comes that close,
# the blockage is cut back to the spacing, and no signal wire fits in the cut.
set block [ord::get_db_block]
set blocked_layer [[ord::get_db_tech] findLayer M5]
set dbu [$block getDbUnitsPerMicron]
set margin_out [expr {round(0.03 * $dbu)}]
set margin_in [expr {round(0.08 * $dbu)}]
set min_width [$blocked_layer getMinWidth]
set blocked_macros 0
set cut_blockages 0

# spacing that the layer asks of its widest metal
set grid_spacing [$blocked_layer getSpacing [expr {1000 * $dbu}] [expr {1000 * $dbu}]]
if {$grid_spacing <= 0} {
  error "no spacing rule on [$blocked_layer getName]"
}

# power grid shapes on the blocked layer
set grid_shapes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if {[$sbox isVia]} {
        foreach via_box [$sbox getViaBoxes] {
          if {[$via_box getTechLayer] eq $blocked_layer} {
            lappend grid_shapes [list [$via_box xMin] [$via_box yMin] [$via_box xMax] \
                                   [$via_box yMax]]
          }
        }
      } elseif {[$sbox getTechLayer] eq $blocked_layer} {
        lappend grid_shapes [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
      }
    }
  }
}
if {[llength $grid_shapes] == 0} {
  error "no power grid on [$blocked_layer getName] to keep the pin blockages clear of"
}

# parts of a rectangle outside another
proc rect_minus {rect hole} {
  lassign $rect x_min y_min x_max y_max
  lassign $hole hole_x_min hole_y_min hole_x_max hole_y_max
  if {$hole_x_min >= $x_max || $hole_x_max <= $x_min || $hole_y_min >= $y_max
      || $hole_y_max <= $y_min} {
    return [list $rect]
  }
  set parts {}
  set middle_x_min [expr {max($x_min, $hole_x_min)}]
  set middle_x_max [expr {min($x_max, $hole_x_max)}]
  lappend parts [list $x_min $y_min $middle_x_min $y_max]
  lappend parts [list $middle_x_max $y_min $x_max $y_max]
  lappend parts [list $middle_x_min $y_min $middle_x_max $hole_y_min]
  lappend parts [list $middle_x_min $hole_y_max $middle_x_max $y_max]
  set kept {}
  foreach part $parts {
    lassign $part part_x_min part_y_min part_x_max part_y_max
    if {$part_x_max > $part_x_min && $part_y_max > $part_y_min} {
      lappend kept $part
    }
  }
  return $kept
}

# blockage clear of the grid by its spacing, without slivers narrower than a wire
proc clear_of_grid {rect shapes spacing min_width} {
  set parts [list $rect]
  foreach shape $shapes {
    lassign $shape x_min y_min x_max y_max
    set hole [list [expr {$x_min - $spacing}] [expr {$y_min - $spacing}] \
                [expr {$x_max + $spacing}] [expr {$y_max + $spacing}]]
    set next_parts {}
    foreach part $parts {
      lappend next_parts {*}[rect_minus $part $hole]
    }
    set parts $next_parts
  }
  set kept {}
  foreach part $parts {
    lassign $part x_min y_min x_max y_max
    if {$x_max - $x_min >= $min_width && $y_max - $y_min >= $min_width} {
      lappend kept $part
    }
  }
  return $kept
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set outline [$inst getBBox]

  # grid shapes that can come near this macro's blockages
  set reach [expr {max($margin_out, $margin_in) + $grid_spacing}]
  set near_shapes {}
  foreach shape $grid_shapes {
    lassign $shape x_min y_min x_max y_max
    if {$x_max > [$outline xMin] - $reach && $x_min < [$outline xMax] + $reach
        && $y_max > [$outline yMin] - $reach && $y_min < [$outline yMax] + $reach} {
      lappend near_shapes $shape
    }
  }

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
    set parts [clear_of_grid [list $left $y_min $right $y_max] $near_shapes $grid_spacing \
                 $min_width]
    if {$parts ne [list [list $left $y_min $right $y_max]]} {
      incr cut_blockages
    }
    foreach part $parts {
      odb::dbObstruction_create $block $blocked_layer {*}$part
    }
  }
  incr blocked_macros
}

puts "M5 blocked along the signal pins of $blocked_macros macros, $cut_blockages blockages\
  cut back from the power grid"
