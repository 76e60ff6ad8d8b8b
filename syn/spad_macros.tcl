# Scratchpad macro placement, one compact strip per half-bank

# Left to itself the macro placer spread the eight macros of a half-bank over
# the whole core, so its address, enable and read-data nets crossed the die.
# The two row macros of a column share every write-data and address pin, so
# they face each other across a channel. The strips sit two deep on each side
# of a free middle corridor, which takes the ports, arbiter and return path.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

set banks 8
set columns 4

proc macro_name {bank half row column} {
  return "g_bank\\\[$bank\\\].u_bank.g_half\\\[$half\\\].u_ram.g_macros.g_row\\\[$row\\\].g_column\\\[$column\\\].g_tile.u_macro"
}

proc plain_name {bank half row column} {
  return "g_bank\[$bank\].u_bank.g_half\[$half\].u_ram.g_macros.g_row\[$row\].g_column\[$column\].g_tile.u_macro"
}

set first [$block findInst [plain_name 0 0 0 0]]
if {$first eq "NULL"} {
  error "spad_macros.tcl: no macro [plain_name 0 0 0 0]"
}
set macro_width [expr {[[$first getMaster] getWidth] / double($dbu)}]
set macro_height [expr {[[$first getMaster] getHeight] / double($dbu)}]

# Spacing (um)
set pin_channel 8.0
set pair_gap 2.0
set strip_gap 10.0
set edge_margin 10.0
# Strips stacked without a gap left the router shorting the wires to pins at a
# macro's top edge against the macro above
set row_gap 2.0
set middle_gap 40.0

set pair_width [expr {2 * $macro_width + $pin_channel}]
set strip_width [expr {$columns * $pair_width + ($columns - 1) * $pair_gap}]
set strip_rows [expr {$banks / 2}]
set band [expr {($core_top - $core_bottom - $strip_rows * $macro_height - ($strip_rows - 2) * $row_gap - $middle_gap) / 2.0}]
set corridor [expr {$core_right - $core_left - 2 * $edge_margin - 4 * $strip_width - 2 * $strip_gap}]
if {$band < 0 || $corridor < 100} {
  error "spad_macros.tcl: core of [expr {$core_right - $core_left}] um is too small for the strips"
}

# A macro's row pins lie on M4 tracks when its lower edge is on the 48 nm grid
proc snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

# Bank b takes strip row b / 2, on the left for even b; half 0 is the inner strip
for {set bank 0} {$bank < $banks} {incr bank} {
  set strip_row [expr {$bank / 2}]
  set left [expr {$bank % 2 == 0}]
  set y [expr {$core_bottom + $band + $strip_row * ($macro_height + $row_gap)}]
  if {$strip_row >= $strip_rows / 2} {
    set y [expr {$y + $middle_gap - $row_gap}]
  }
  set y [snap $y 0.048]

  for {set half 0} {$half < 2} {incr half} {
    if {$left} {
      set strip_x [expr {$core_left + $edge_margin + (1 - $half) * ($strip_width + $strip_gap)}]
    } else {
      set strip_x [expr {$core_right - $edge_margin - $strip_width - (1 - $half) * ($strip_width + $strip_gap)}]
    }

    for {set column 0} {$column < $columns} {incr column} {
      set pair_x [expr {$strip_x + $column * ($pair_width + $pair_gap)}]
      set row0_x [snap $pair_x 0.001]
      set row1_x [snap [expr {$pair_x + $macro_width + $pin_channel}] 0.001]
      place_macro -macro_name [macro_name $bank $half 0 $column] -location [list $row0_x $y] -orientation MY
      place_macro -macro_name [macro_name $bank $half 1 $column] -location [list $row1_x $y] -orientation R0
    }
  }
}
