# ============================================================================
# asl_fbtx_macros.tcl : macro placement of the asl_fbtx parent
# ============================================================================
# The four pick macros stand in one column against the left edge of the
# core in R0, and the cells fill one rectangle beside them. The pick part
# has its pins on its right edge only, so in R0 every pin faces the cells.
# Neither the left edge nor the top and bottom edges in front of the column
# take ports (ASL_PINS_ARGS_asl_fbtx in config.mk).
#
# The macro placer put three macros 3 um from the top edge, in front of 986
# ports, and global routing ended in congestion (GRT-0116) with most of its
# overflow over the macros, where only M7 is open. Hold repair after CTS had
# met hold on that placement.
#
# A square of the four at the die centre left the cells in a ring around
# it. Hold repair after CTS stopped at its buffer cap with -268.9 ps left on
# fbtx_metric_q, a flop-to-flop path with no logic, and with a 12 um channel
# through the square at -41.8 ps.
#
# With this column, hold repair after CTS met hold (-99.1 ps on 1,739
# endpoints before it, +10.0 ps after 4,272 buffers), with 61.4 ps of setup
# slack. Global routing then ended in congestion (GRT-0116, 29,643 overflow,
# all of it over the macros), because the pick abstract had 67 of its 152
# signal pins on its left edge, 1.1 um from the die edge, and 14 on its top
# and bottom edges, 0.1 um from the next macro. Only 71 were on the right
# edge.
#
# With the pick's pins held to its right edge, hold repair after CTS met hold
# (-51.4 ps on 1,607 endpoints before it, +10.0 ps after 3,413 buffers), with
# 76.3 ps of setup slack. Global routing still ended in congestion
# (GRT-0116, 4,451 overflow), 3,927 of it over the bottom macro, crossed by
# the nets of the 472 ports that had been placed on the bottom edge below the
# column.
#
# With the ports also kept off the top and bottom edges in front of the
# column, hold repair after CTS met hold (-81.5 ps on 1,789 endpoints before
# it, +10.0 ps after 4,537 buffers), with 1.6 ps of setup slack to the output
# port fbtx_tl_clr_tag[17]. Global routing finished without overflow.
# Detailed routing needs about 20 GB at four threads, so it must run with no
# other layout beside it. Routed that way, the parent met with 42.7 ps of WC
# setup and 2.6 ps of BC hold slack.
set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set core        [$block getCoreArea]
set site_width  0.054
set row_height  0.27

# ---------------------------------------------------------------- column
set master [[lindex [find_macros] 0] getMaster]
set height [expr {double([$master getHeight]) / $dbu}]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_h [expr {double([$core yMax] - [$core yMin]) / $dbu}]
set column [expr {4 * $height + 0.3}]

if { $column > $core_h } {
  error "asl_fbtx_macros: column of four picks ($column um) is taller than the core ($core_h um)"
}

set x0 [expr {ceil($core_x / $site_width) * $site_width}]
set y0 [expr {$core_y + floor(($core_h - $column) / 2 / $row_height) * $row_height}]

# ---------------------------------------------------------------- macros
# place_macro snaps a location to the macro's pin grid, so each macro starts
# from the snapped box of the one below, 0.1 um clear of it.
proc place_pick {lane x y} {
  set name "g_table.g_choice\\\[$lane\\\].u_pick"
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  return [[[ord::get_db_block] findInst $name] getBBox]
}

set y $y0
for {set lane 0} {$lane < 4} {incr lane} {
  set box [place_pick $lane $x0 $y]
  set x0  [expr {double([$box xMin]) / $dbu}]
  set y   [expr {double([$box yMax]) / $dbu + 0.1}]
}
