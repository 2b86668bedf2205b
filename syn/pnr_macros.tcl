set block [ord::get_db_block]
set cut_layer [[ord::get_db_tech] findLayer V4]

# VIA BLOCKAGES AT MACRO PINS
# A via from M5 onto a 24 nm macro pin on M4 brings an enclosure and area patch longer than the
# pin, which come too near the supply stripes that fakeregfile_128x64 starts 24 nm behind its
# pins. V4 is blocked over each pin and one pin length on either side, so that the router enters
# the pins by straight M4 wires, as on the macros whose obstruction covers their pins.
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set length [expr {[$pin xMax] - [$pin xMin]}]
    odb::dbObstruction_create $block $cut_layer [expr {[$pin xMin] - $length}] [$pin yMin] \
      [expr {[$pin xMax] + $length}] [$pin yMax]
  }
}
