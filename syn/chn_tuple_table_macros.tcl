# Tuple table macro grid for make pnr.

# Each macro has every pin on its left edge, so each one gets a routing channel on its left and
# the grid keeps the same orientation throughout. Way 0 fills the lower rows and way 1 the upper
# ones, column by column, so a way's read data meet in one band of the die.
set macro_channel 10.0
set row_gap 8.0
set columns_per_row 11

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set site_w 0.054
set row_h 0.270

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_way\\?\[(\d+)\\?\].*g_bank\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} $name -> way bank column]} {
    error "macro $name: no way, bank and column in its name"
  }
  lappend macros [list $way $bank $column $name]
}
set macros [lsort -integer -index 2 $macros]
set macros [lsort -integer -index 1 $macros]
set macros [lsort -integer -index 0 $macros]
if {[llength $macros] == 0} {
  error "no fakeregfile_128x64 macros"
}

set master [[$block findInst [lindex $macros 0 3]] getMaster]
set macro_w [expr {[$master getWidth] / double($dbu)}]
set macro_h [expr {[$master getHeight] / double($dbu)}]

# GRID ORIGIN
set rows [expr {([llength $macros] + $columns_per_row - 1) / $columns_per_row}]
set grid_w [expr {$columns_per_row * ($macro_channel + $macro_w)}]
set grid_h [expr {$rows * $macro_h + ($rows - 1) * $row_gap}]
set die_w [expr {[$die dx] / double($dbu)}]
set die_h [expr {[$die dy] / double($dbu)}]
set origin_x [expr {($die_w - $grid_w) / 2.0 + $macro_channel}]
set origin_y [expr {($die_h - $grid_h) / 2.0}]
if {$origin_x < 20.0 || $origin_y < 20.0} {
  error "macro grid $grid_w x $grid_h um leaves under 20 um for the ports in a $die_w x $die_h um die"
}

# PLACEMENT
set index 0
foreach macro $macros {
  set row [expr {$index / $columns_per_row}]
  set column [expr {$index % $columns_per_row}]
  set x [expr {$origin_x + $column * ($macro_channel + $macro_w)}]
  set y [expr {$origin_y + $row * ($macro_h + $row_gap)}]
  set x [expr {round($x / $site_w) * $site_w}]
  set y [expr {round($y / $row_h) * $row_h}]
  place_macro -macro_name [lindex $macro 3] -location [list $x $y] -orientation R0
  incr index
}
puts "placed $index macros in $rows rows of $columns_per_row"
