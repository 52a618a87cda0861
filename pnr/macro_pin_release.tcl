# Take the pin keepouts of pnr/macro_pin_keepout.tcl off once the routes are final

# They guide the router only. Left in place, a supply strap that crosses one
# reads as a short in later checks of the database.
set release_count 0
set release_block [ord::get_db_block]
set release_macros {}
foreach inst [$release_block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match fakeregfile_* [$master getName]]} {
    lappend release_macros [$inst getBBox]
  }
}
foreach obstruction [$release_block getObstructions] {
  set box [$obstruction getBBox]
  if {[[$box getTechLayer] getName] ne "M5"} {
    continue
  }
  foreach macro $release_macros {
    if {[$box xMin] >= [$macro xMin] && [$box xMax] <= [$macro xMax]
        && [$box yMin] >= [$macro yMin] && [$box yMax] <= [$macro yMax]} {
      odb::dbObstruction_destroy $obstruction
      incr release_count
      break
    }
  }
}
puts "macro_pin_release: $release_count keepouts"
