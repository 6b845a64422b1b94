# Register file offsets
# Sourced after macro placement.

# The register file's signal pins sit on M4 at its edge, 24 nm from the ends of its
# own M4 supply straps. At some offsets of the macro against the M3 and M5 tracks
# the router leaves spacing violations on every pin of the macro, and no later
# iteration clears them. Move each register file by less than half a track period
# to an offset, per orientation, at which every pin was seen to route clean.
set track_period [ord::microns_to_dbu 0.144]
set clean_offsets {R0 0.089 MX 0.137 MY 0.027 R180 0.027}

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }

  # Find the shortest move to the clean offset
  set box [$inst getBBox]
  set x [$box xMin]
  set target [ord::microns_to_dbu [dict get $clean_offsets [$inst getOrient]]]
  set shift [expr {($target - $x % $track_period + $track_period) % $track_period}]
  if {$shift > $track_period / 2} {
    set shift [expr {$shift - $track_period}]
  }

  # Move the macro and keep its placement status
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] [$box yMin]
  $inst setPlacementStatus $status
  puts "macro offsets: [$inst getName] [$inst getOrient] moved by [ord::dbu_to_microns $shift] um"
}
