# keep vias off the pin edges of the register file macros

# The M4 pins of the fakeregfile macros end 0.024 um short of the macros'
# own M4 supply stripes, so a via dropped onto a pin from M5 reaches the
# stripes. An M5 blockage over each pin column makes the router leave the
# pins on M4.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set via_layer [$tech findLayer V4]
set wire_layer [$tech findLayer M5]
set outside [ord::microns_to_dbu 0.072]
set inside [ord::microns_to_dbu 0.120]
set macro_count 0

foreach inst [$block getInsts] {
  if { ![string match fakeregfile_* [[$inst getMaster] getName]] } {
    continue
  }

  # pin column
  set x_min {}
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    set box [$iterm getBBox]
    if { $x_min eq {} } {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x_min y_min x_max y_max
    } else {
      set x_min [expr { min($x_min, [$box xMin]) }]
      set y_min [expr { min($y_min, [$box yMin]) }]
      set x_max [expr { max($x_max, [$box xMax]) }]
      set y_max [expr { max($y_max, [$box yMax]) }]
    }
  }
  if { $x_min eq {} } {
    continue
  }

  # widen towards the macro body, which lies on the far side of the column
  set body [$inst getBBox]
  if { $x_max - $x_min < $y_max - $y_min } {
    if { $x_min - [$body xMin] < [$body xMax] - $x_max } {
      set x_max [expr { $x_max + $inside }]
      set x_min [expr { $x_min - $outside }]
    } else {
      set x_min [expr { $x_min - $inside }]
      set x_max [expr { $x_max + $outside }]
    }
  } else {
    if { $y_min - [$body yMin] < [$body yMax] - $y_max } {
      set y_max [expr { $y_max + $inside }]
      set y_min [expr { $y_min - $outside }]
    } else {
      set y_min [expr { $y_min - $inside }]
      set y_max [expr { $y_max + $outside }]
    }
  }
  foreach layer [list $via_layer $wire_layer] {
    odb::dbObstruction_create $block $layer $x_min $y_min $x_max $y_max
  }
  incr macro_count
}
puts "macro pin blockages on $macro_count macros"
