# macros of a unit in KNP_MACRO_GRIDS in rows of column pairs
# Each pair stands back to back (R0 and MY) so that every column has its pins
# on a channel. The macros of one master form a block of their own, and the
# blocks are stacked up the core, largest macro first. Fixed macros are left
# in place by the macro placer.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

proc knp_grid_error {message} {
  error "knp macro grid: $::env(DESIGN_NAME): $message"
}

proc knp_microns {value} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [format %.2f [expr {double($value) / $dbu}]]
}

# macros by master
set instances [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend instances [$master getName] [list [$inst getName] $inst]
  }
}
set groups {}
dict for {name members} $instances {
  set master [[lindex $members 0 1] getMaster]
  lappend groups [list $name [expr {[$master getWidth] * [$master getHeight]}] \
    $master [lsort -index 0 $members]]
}
set groups [lsort -integer -decreasing -index 1 [lsort -index 0 $groups]]
if {[llength $groups] == 0} {
  knp_grid_error "no macros to place"
}

# rows of each block, or one count for every block
set rows_list [split $::env(KNP_MACRO_ROWS) ,]
if {[llength $rows_list] == 1} {
  set rows_list [lrepeat [llength $groups] [lindex $rows_list 0]]
}
if {[llength $rows_list] != [llength $groups]} {
  knp_grid_error "[llength $rows_list] row counts for [llength $groups] macro\
    masters ([join [lmap group $groups {lindex $group 0}] {, }])"
}

# place_macro moves each macro by up to one track to put its pins on the
# routing grid, so the spacing gets 0.1 um beyond the two halos to keep them
# apart
set gap_x [expr {round((2 * $halo_x + 0.1) * $dbu)}]
set gap_y [expr {round((2 * $halo_y + 0.1) * $dbu)}]

# block sizes
set blocks {}
set total_height 0
foreach group $groups rows $rows_list {
  lassign $group name area master members
  set count [llength $members]
  if {![string is integer -strict $rows] || $rows < 1 || $rows > $count} {
    knp_grid_error "$rows rows for $count $name macros"
  }
  set width [$master getWidth]
  set height [$master getHeight]
  set pairs [expr {($count + 2 * $rows - 1) / (2 * $rows)}]
  set pair_width [expr {2 * $width + $gap_x}]
  set space_x [expr {([$core dx] - $pairs * $pair_width) / ($pairs + 1)}]
  set block_height [expr {$rows * $height + ($rows - 1) * $gap_y}]
  if {$space_x < $gap_x} {
    knp_grid_error "$count $name macros in $pairs column pairs need\
      [knp_microns [expr {$pairs * $pair_width + ($pairs + 1) * $gap_x}]] um\
      across, and the core is [knp_microns [$core dx]] um wide"
  }
  lappend blocks [list $name $members $rows $pairs $width $height $space_x \
    $block_height]
  incr total_height $block_height
}
set margin_y [expr {([$core dy] - $total_height) / ([llength $blocks] + 1)}]
if {$margin_y < $gap_y} {
  knp_grid_error "macro rows of [knp_microns $total_height] um in all need\
    [knp_microns [expr {$total_height + ([llength $blocks] + 1) * $gap_y}]] um\
    with their channels, and the core is [knp_microns [$core dy]] um high"
}

# placement, bottom block first
set y_block [expr {[$core yMin] + $margin_y}]
foreach entry $blocks {
  lassign $entry name members rows pairs width height space_x block_height
  set pair_width [expr {2 * $width + $gap_x}]
  set index 0
  foreach member $members {
    set pair [expr {$index / (2 * $rows)}]
    set side [expr {($index / $rows) % 2}]
    set row [expr {$index % $rows}]
    set x [expr {[$core xMin] + ($pair + 1) * $space_x + $pair * $pair_width
      + $side * ($width + $gap_x)}]
    set y [expr {$y_block + $row * ($height + $gap_y)}]
    set orientation [expr {$side ? "MY" : "R0"}]
    place_macro -macro_name [lindex $member 0] \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation $orientation
    incr index
  }
  puts "knp macro grid: [llength $members] $name, rows $rows, column\
    pairs $pairs, channels of [knp_microns $space_x] um between the pairs\
    and at the core edges, bottom at [knp_microns [expr {$y_block - [$core yMin]}]] um"
  set y_block [expr {$y_block + $block_height + $margin_y}]
}
puts "knp macro grid: channels of [knp_microns $margin_y] um above and below\
  every block"

# check the placed macros, which place_macro may have moved to the track grid
set halo_dbu_x [expr {round($halo_x * $dbu)}]
set halo_dbu_y [expr {round($halo_y * $dbu)}]
set boxes {}
foreach group $groups {
  foreach member [lindex $group 3] {
    set box [[lindex $member 1] getBBox]
    set bounds [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    lassign $bounds x_min y_min x_max y_max
    if {$x_min - $halo_dbu_x < [$core xMin] || $y_min - $halo_dbu_y < [$core yMin]
        || $x_max + $halo_dbu_x > [$core xMax] || $y_max + $halo_dbu_y > [$core yMax]} {
      knp_grid_error "[lindex $member 0] and its halo leave the core"
    }
    lappend boxes [list [lindex $member 0] $bounds]
  }
}
set count [llength $boxes]
for {set i 0} {$i < $count} {incr i} {
  lassign [lindex $boxes $i 1] ax_min ay_min ax_max ay_max
  for {set j [expr {$i + 1}]} {$j < $count} {incr j} {
    lassign [lindex $boxes $j 1] bx_min by_min bx_max by_max
    set space_x [expr {max($bx_min - $ax_max, $ax_min - $bx_max)}]
    set space_y [expr {max($by_min - $ay_max, $ay_min - $by_max)}]
    if {$space_x < 2 * $halo_dbu_x && $space_y < 2 * $halo_dbu_y} {
      knp_grid_error "the halos of [lindex $boxes $i 0] and [lindex $boxes $j 0]\
        overlap"
    }
  }
}
