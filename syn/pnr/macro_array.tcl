# Macro array of plm_ram, one block per row group, placed from the names of
# the macro instances
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set macro_w $::env(PNR_MACRO_W)
set macro_h $::env(PNR_MACRO_H)
set channel $::env(PNR_CHANNEL)
set back_gap $::env(PNR_BACK_GAP)
set row_gap $::env(PNR_ROW_GAP)
set block_gap $::env(PNR_BLOCK_GAP)
set margin $::env(PNR_MARGIN)
set block_rows $::env(PNR_BLOCK_ROWS)
set block_pairs $::env(PNR_BLOCK_PAIRS)
set blocks_across $::env(PNR_BLOCKS_ACROSS)

set pair_pitch [expr {2 * $macro_w + $channel + $back_gap}]
set row_pitch [expr {$macro_h + $row_gap}]
set block_pitch_x [expr {$block_pairs * $pair_pitch - $back_gap + $block_gap}]
set block_pitch_y [expr {$block_rows * $row_pitch - $row_gap + $block_gap}]
set per_row [expr {2 * $block_pairs}]

# Columns of one RAM row sit side by side, so they share a channel
set cols 0
set macros {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set pattern {g_group\\?\[([0-9]+)\\?\].*g_row\\?\[([0-9]+)\\?\].*g_col\\?\[([0-9]+)\\?\]}
  if {![regexp $pattern $name -> group row col]} {
    error "macro $name is not part of a plm_ram row group"
  }
  lappend macros [list $group $row $col $inst]
  set cols [expr {max($cols, $col + 1)}]
}

set x0 [expr {[$core xMin] / double($dbu) + $margin}]
set y0 [expr {[$core yMin] / double($dbu) + $margin}]

foreach macro $macros {
  lassign $macro group row col inst
  set index [expr {$row * $cols + $col}]
  if {$index >= $block_rows * $per_row} {
    error "macro [$inst getName] does not fit in its block"
  }
  set block_x [expr {$x0 + ($group % $blocks_across) * $block_pitch_x}]
  set block_y [expr {$y0 + ($group / $blocks_across) * $block_pitch_y}]
  set slot [expr {$index % $per_row}]
  set pair [expr {$slot / 2}]

  # Left of the channel mirrored, right of it as drawn
  if {$slot % 2 == 0} {
    set x [expr {$block_x + $pair * $pair_pitch}]
    set orient MY
  } else {
    set x [expr {$block_x + $pair * $pair_pitch + $macro_w + $channel}]
    set orient R0
  }
  set y [expr {$block_y + ($index / $per_row) * $row_pitch}]

  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}

puts "placed [llength $macros] macros in blocks of $block_rows rows of $per_row"
