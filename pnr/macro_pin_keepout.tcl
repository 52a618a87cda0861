# Keep vias off the pins of the register-file macros, ahead of pin access

# The fakeregfile abstracts run their M4 power straps to 48 nm from the pin
# edge, and those straps are wide metal, which needs 72 nm of space. A via
# dropped onto such a pin puts its M4 enclosure inside that space, so we
# block M5 over the pin strip and the pins are reached from outside on M4.
set keepout_depth 0.1
set keepout_layer M5

proc keepout_strip {inst layer depth} {
  set block [ord::get_db_block]
  set units [$block getDbUnitsPerMicron]
  set box [$inst getBBox]
  set pins_low {}
  set pins_high {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    lappend pins_low [$pin xMin] [$pin yMin]
    lappend pins_high [$pin xMax] [$pin yMax]
  }
  if {$pins_low eq {}} {
    return
  }
  set x_low [tcl::mathfunc::min {*}[lmap {x y} $pins_low {set x}]]
  set x_high [tcl::mathfunc::max {*}[lmap {x y} $pins_high {set x}]]
  set y_low [tcl::mathfunc::min {*}[lmap {x y} $pins_low {set y}]]
  set y_high [tcl::mathfunc::max {*}[lmap {x y} $pins_high {set y}]]

  # Pins on the left edge reach inward to the right, and the other way round
  set reach [expr {round($depth * $units)}]
  if {$x_low == [$box xMin]} {
    set strip [list [$box xMin] $y_low [expr {[$box xMin] + $reach}] $y_high]
  } elseif {$x_high == [$box xMax]} {
    set strip [list [expr {[$box xMax] - $reach}] $y_low [$box xMax] $y_high]
  } else {
    puts "macro_pin_keepout: pins of [$inst getName] are on no vertical edge"
    return
  }

  # Spacing to the blockage is that of a minimum-width wire, not of wide metal
  set obstruction [odb::dbObstruction_create $block $layer {*}$strip]
  $obstruction setEffectiveWidth [$layer getWidth]
  return $obstruction
}

set keepout_count 0
set keepout_tech_layer [[ord::get_db_tech] findLayer $keepout_layer]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match fakeregfile_* [$master getName]]} {
    if {[keepout_strip $inst $keepout_tech_layer $keepout_depth] ne ""} {
      incr keepout_count
    }
  }
}
puts "macro_pin_keepout: $keepout_count register-file macros"
