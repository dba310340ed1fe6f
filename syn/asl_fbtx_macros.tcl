# ============================================================================
# asl_fbtx_macros.tcl : macro placement of the asl_fbtx parent
# ============================================================================
# Every signal pin of a pick macro is on its right edge in R0. The four
# macros abut in a square at the centre of the die, the left column mirrored
# so that every pin edge faces outward into the ring of standard cells. The
# die edges stay free for the unit's ports, 4,096 of them the to-leaf read
# data.
#
# The macro placer put three macros 3 um from the top edge, in front of 986
# ports, and global routing ended in congestion (GRT-0116) with most of its
# overflow over the macros, where only M7 is open.
#
# This placement at 40% lowered the weighted congestion estimate of global
# placement from 1.24 to 1.14, but hold repair after clock tree synthesis
# stopped at its buffer cap (6,666 buffers) with -268.9 ps left, against
# -69.7 ps before repair and +10.0 ps after it with the placer's macros. The
# worst endpoint, fbtx_metric_q[4], is loaded straight from
# fbtx_metric_q[3], so the miss is clock skew between neighbouring flops.
# The clock tree itself was not examined, and the run was not routed.

set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set die         [$block getDieArea]
set site_width  0.054
set row_height  0.27

# ---------------------------------------------------------------- block corner
set master   [[lindex [find_macros] 0] getMaster]
set width    [expr {double([$master getWidth]) / $dbu}]
set height   [expr {double([$master getHeight]) / $dbu}]
set centre_x [expr {double([$die xMin] + [$die xMax]) / 2 / $dbu}]
set centre_y [expr {double([$die yMin] + [$die yMax]) / 2 / $dbu}]

set x0 [expr {floor(($centre_x - $width) / $site_width) * $site_width}]
set y0 [expr {floor(($centre_y - $height) / $row_height) * $row_height}]

# ---------------------------------------------------------------- macros
# place_macro snaps a location to the macro's pin grid, so the other three
# start from the snapped box of the first, 0.1 um clear of it.
proc place_pick {lane x y orientation} {
  set name "g_table.g_choice\\\[$lane\\\].u_pick"
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  return [[[ord::get_db_block] findInst $name] getBBox]
}

set first [place_pick 0 $x0 $y0 MY]
set x1 [expr {double([$first xMax]) / $dbu + 0.1}]
set y1 [expr {double([$first yMax]) / $dbu + 0.1}]
set x0 [expr {double([$first xMin]) / $dbu}]
set y0 [expr {double([$first yMin]) / $dbu}]

place_pick 1 $x0 $y1 MY
place_pick 2 $x1 $y0 R0
place_pick 3 $x1 $y1 R0
