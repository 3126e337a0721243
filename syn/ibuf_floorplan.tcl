# ============================================================================
# ibuf_floorplan.tcl : SRAM macro placement of grm_ibuf
# ============================================================================

# The signal pins of every macro lie on Metal2 along one long edge, and over
# the array only Metal4 (in part) and Metal5 can be routed. The macros are
# therefore set along the top and bottom edges of the core with their pins
# facing the cells, so that no route has to cross an array, and a band in
# front of each pin edge is kept free of cells for the pins to fan out.

# Layout
# Bank 0 and the link RAM sit on the top edge in R0, bank 1 on the bottom
# edge in MX. Distances are in microns.
set edge_gap  40.0
set macro_gap 30.0
set pin_band  15.0

set top_row    {g_bank*0*.u_ram.g_256x80.u_low g_bank*0*.u_ram.g_256x80.u_high}
set link_ram   {u_lists.u_link_ram.g_512x32.u_ram}
set bottom_row {g_bank*1*.u_ram.g_256x80.u_low g_bank*1*.u_ram.g_256x80.u_high}

set block [ord::get_db_block]
set core  [$block getCoreArea]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]

proc find_macro { pattern } {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] isBlock] && [string match $pattern [$inst getName]] } {
      lappend found $inst
    }
  }
  if { [llength $found] != 1 } {
    error "ibuf_floorplan: [llength $found] macros match $pattern"
  }
  return [lindex $found 0]
}

# Snap down to the site grid of the core
proc snap { value origin step } {
  return [expr {$origin + int(($value - $origin) / $step) * $step}]
}

# Place one macro with its lower left corner at x, y (database units)
proc put_macro { inst x y orient } {
  global core site_width row_height
  $inst setOrient $orient
  $inst setLocation [snap $x [$core xMin] $site_width] [snap $y [$core yMin] $row_height]
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  puts [format "ibuf_floorplan: %s %s at %.2f %.2f to %.2f %.2f" [$inst getName] $orient \
    [ord::dbu_to_microns [$box xMin]] [ord::dbu_to_microns [$box yMin]] \
    [ord::dbu_to_microns [$box xMax]] [ord::dbu_to_microns [$box yMax]]]
}

# Keep cells out of the band in front of the pin edge
proc keep_pin_band { inst side } {
  global pin_band
  set box  [$inst getBBox]
  set band [ord::microns_to_dbu $pin_band]
  if { $side eq "below" } {
    odb::dbBlockage_create [ord::get_db_block] [$box xMin] [expr {[$box yMin] - $band}] \
      [$box xMax] [$box yMin]
  } else {
    odb::dbBlockage_create [ord::get_db_block] [$box xMin] [$box yMax] \
      [$box xMax] [expr {[$box yMax] + $band}]
  }
}

# ============================================================================
# Top edge
# ============================================================================
set x [expr {[$core xMin] + [ord::microns_to_dbu $edge_gap]}]
foreach pattern $top_row {
  set inst [find_macro $pattern]
  set height [[$inst getMaster] getHeight]
  put_macro $inst $x [expr {[$core yMax] - $height}] R0
  keep_pin_band $inst below
  set x [expr {[[$inst getBBox] xMax] + [ord::microns_to_dbu $macro_gap]}]
}

set inst [find_macro $link_ram]
set master [$inst getMaster]
put_macro $inst [expr {[$core xMax] - [ord::microns_to_dbu $edge_gap] - [$master getWidth]}] \
  [expr {[$core yMax] - [$master getHeight]}] R0
keep_pin_band $inst below
if { [[$inst getBBox] xMin] < $x } {
  error "ibuf_floorplan: the core is too narrow for the top row"
}

# ============================================================================
# Bottom edge
# ============================================================================
# MX mirrors the pin edge to the top of the macro
set x [expr {[$core xMin] + [ord::microns_to_dbu $edge_gap]}]
foreach pattern $bottom_row {
  set inst [find_macro $pattern]
  put_macro $inst $x [$core yMin] MX
  keep_pin_band $inst above
  set x [expr {[[$inst getBBox] xMax] + [ord::microns_to_dbu $macro_gap]}]
}
