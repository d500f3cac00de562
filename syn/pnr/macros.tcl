# Columns of SRAM macros for the units that have them

# The fakeram macros have all their pins on the left edge. We set the columns
# in back-to-back pairs, the left one as is and the right one mirrored, so that
# every pin faces a channel of standard cells and no pin faces another macro.
# Placing them here takes seconds, where the automatic placer took many minutes
# on the scratchpad's 36 macros.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

if {[llength $macros] > 0} {
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set gap_x [expr {round(2 * $halo_x * $dbu)}]
  set gap_y [expr {round(2 * $halo_y * $dbu)}]
  set core [$block getCoreArea]
  set core_lx [$core xMin]
  set core_ly [$core yMin]
  set core_width [$core dx]
  set core_height [$core dy]
  set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
  set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

  # The macro pins are on M4, whose tracks lie 48 nm apart from the die origin,
  # and rows are 270 nm high. A macro off that grid has no access point on its
  # pins, so each one goes on the common 2.16 um grid of both.
  set grid_y [expr {round(2.16 * $dbu)}]

  # Stacks, tallest macros first and banks in name order
  # MACRO_COLUMN_LIMIT, where a unit sets it, caps the macros in one column.
  set column_limit 0
  if {[info exists ::env(MACRO_COLUMN_LIMIT)]} {
    set column_limit $::env(MACRO_COLUMN_LIMIT)
  }
  set columns {}
  set column {}
  set column_height 0
  set entries {}
  foreach inst $macros {
    lappend entries [list [$inst getName] [[$inst getMaster] getHeight] $inst]
  }
  set entries [lsort -integer -decreasing -index 1 [lsort -dictionary -index 0 $entries]]
  foreach entry $entries {
    set inst [lindex $entry 2]
    set height [[$inst getMaster] getHeight]
    set needed [expr {$column_height == 0 ? $height : $column_height + $gap_y + $grid_y + $height}]
    set full [expr {$column_limit > 0 && [llength $column] >= $column_limit}]
    if {($needed > $core_height || $full) && [llength $column] > 0} {
      lappend columns $column
      set column {}
      set needed $height
    }
    if {$needed > $core_height} {
      error "macro [$inst getName] is taller than the core"
    }
    lappend column $inst
    set column_height $needed
  }
  lappend columns $column

  # Width of each column and of the channels between the pairs
  set used 0
  set widths {}
  foreach column $columns {
    set width 0
    foreach inst $column {
      set width [expr {max($width, [[$inst getMaster] getWidth])}]
    }
    lappend widths $width
    incr used $width
  }
  set pairs [expr {([llength $columns] + 1) / 2}]
  incr used [expr {$gap_x * ([llength $columns] - $pairs)}]
  set channel [expr {($core_width - $used) / ($pairs + 1)}]
  if {$channel < 10 * $dbu} {
    error "[llength $columns] macro columns leave channels of [expr {$channel / double($dbu)}] um"
  }
  puts "macro columns [llength $columns], channels [format %.1f [expr {$channel / double($dbu)}]] um"

  # Place and lock each column, centred in height
  set x [expr {$core_lx + $channel}]
  set index 0
  foreach column $columns width $widths {
    set stack 0
    foreach inst $column {
      incr stack [expr {[[$inst getMaster] getHeight] + $gap_y}]
    }
    set stack [expr {$stack - $gap_y}]
    set y [expr {$core_ly + ($core_height - $stack) / 2}]
    set y [expr {($y / $grid_y) * $grid_y}]
    set x_snapped [expr {$core_lx + (($x - $core_lx) / $site_width) * $site_width}]
    set orient [expr {$index % 2 == 0 ? "R0" : "MY"}]
    foreach inst $column {
      place_macro -macro_name [$inst getName] \
        -location [list [expr {$x_snapped / double($dbu)}] [expr {$y / double($dbu)}]] \
        -orientation $orient -exact
      $inst setPlacementStatus FIRM
      set y [expr {$y + [[$inst getMaster] getHeight] + $gap_y}]
      set y [expr {(($y + $grid_y - 1) / $grid_y) * $grid_y}]
    }
    if {$index % 2 == 0} {
      set x [expr {$x + $width + $gap_x}]
    } else {
      set x [expr {$x + $width + $channel}]
    }
    incr index
  }
}
