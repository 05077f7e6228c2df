# Global route hook: keeps signal wires on M5 off every register-file macro,
# but for the strip of its pin edge.
#
# The macros carry their M4 pins on one edge, with supply rails on M4 from
# 48 nm inside it. A via down from an M5 track inside the macro left the pin's
# wire ending beside a rail.
set block [ord::get_db_block]
set m5 [[[ord::get_db] getTech] findLayer M5]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set body [$inst getBBox]
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  if {$pin eq ""} {
    continue
  }
  if {[$pin xMin] + [$pin xMax] < [$body xMin] + [$body xMax]} {
    odb::dbObstruction_create $block $m5 [$pin xMax] [$body yMin] [$body xMax] [$body yMax]
  } else {
    odb::dbObstruction_create $block $m5 [$body xMin] [$body yMin] [$pin xMin] [$body yMax]
  }
}
