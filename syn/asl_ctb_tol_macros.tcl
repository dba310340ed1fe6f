# ============================================================================
# asl_ctb_tol_macros.tcl : macro placement of the asl_ctb_tol parent
# ============================================================================
# Each bank of the table takes one horizontal band of the core. Its arrival
# part stands at the left end of the band, and its nine register files (the
# eight table columns, then the pointer file) stand in one row to the right
# of it, each with a channel of cells in front of its pin edge.
#
# The arrival parts are kept apart, one to a band, because their abstract
# obstructs every layer up to M6. When the macro placer packed six of them
# into one block, global routing overflowed over that block. The gap of
# about 25 um between neighbouring parts, and the 10 um between each part
# and the left core edge, carry the nets of the part pins on its top, bottom
# and left edges. The left edge of the die takes no ports, nor do the top
# and bottom edges in front of the column of parts (ASL_PINS_ARGS_asl_ctb_tol
# in config.mk).
#
# Every pin of fakeregfile_128x64 is on its left edge, on M4, and the file
# obstructs M1 to M4 only. In R0 each file therefore faces the channel to its
# left, which holds its write select and history, and its read data crosses
# the files to the right on M5 to M7 to reach the ports.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set banks 8

set arrival_gap   10.0
set arrival_file  24.0
set file_channel  18.0

# ---------------------------------------------------------------- macros
set arrivals {}
set files    {}
foreach inst [find_macros] {
  set name   [$inst getName]
  set master [[$inst getMaster] getName]
  if { ![regexp {g_bank\\?\[(\d+)\\?\]} $name -> bank] } {
    error "asl_ctb_tol_macros: macro $name is in no bank"
  }
  if { $master eq "asl_ctb_arrival" } {
    dict set arrivals $bank $inst
  } elseif { [regexp {g_col\\?\[(\d+)\\?\]} $name -> col] } {
    dict set files $bank $col $inst
  } elseif { [string match *u_ptr_ram* $name] } {
    dict set files $bank 8 $inst
  } else {
    error "asl_ctb_tol_macros: macro $name ($master) is not expected"
  }
}

if { [dict size $arrivals] != $banks } {
  error "asl_ctb_tol_macros: [dict size $arrivals] arrival parts, $banks expected"
}
for {set bank 0} {$bank < $banks} {incr bank} {
  if { ![dict exists $files $bank] || [dict size [dict get $files $bank]] != 9 } {
    error "asl_ctb_tol_macros: bank $bank does not hold nine register files"
  }
}

# ---------------------------------------------------------------- sizes
proc micron {value} {
  return [expr {double($value) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

set arrival_master [[dict get $arrivals 0] getMaster]
set file_master    [[dict get $files 0 0] getMaster]
set arrival_w [micron [$arrival_master getWidth]]
set arrival_h [micron [$arrival_master getHeight]]
set file_w    [micron [$file_master getWidth]]
set file_h    [micron [$file_master getHeight]]

set core_x0 [micron [$core xMin]]
set core_y0 [micron [$core yMin]]
set core_x1 [micron [$core xMax]]
set core_y1 [micron [$core yMax]]
set band    [expr {($core_y1 - $core_y0) / $banks}]

set file_x0   [expr {$core_x0 + $arrival_gap + $arrival_w + $arrival_file}]
set file_step [expr {$file_w + $file_channel}]
set row_end   [expr {$file_x0 + 8 * $file_step + $file_w}]

if { $band < $arrival_h + 20.0 } {
  error "asl_ctb_tol_macros: band of $band um leaves under 20 um between arrival parts"
}
if { $row_end > $core_x1 - 15.0 } {
  error "asl_ctb_tol_macros: row of files ends at $row_end um, within 15 um of the core edge"
}

# ---------------------------------------------------------------- placement
for {set bank 0} {$bank < $banks} {incr bank} {
  set middle [expr {$core_y0 + ($bank + 0.5) * $band}]

  set inst [dict get $arrivals $bank]
  place_macro -macro_name [$inst getName] -orientation R0 \
    -location [list [expr {$core_x0 + $arrival_gap}] [expr {$middle - $arrival_h / 2}]]

  for {set col 0} {$col < 9} {incr col} {
    set inst [dict get $files $bank $col]
    place_macro -macro_name [$inst getName] -orientation R0 \
      -location [list [expr {$file_x0 + $col * $file_step}] [expr {$middle - $file_h / 2}]]
  }
}
