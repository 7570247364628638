set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set target [expr {round($::env(COPY_DISTANCE_UM) * $dbu)}]

# COPY CELLS
# A copy is a kept cv_tmr_copy or cv_sync instance whose name ends in the index of its generate
# block, as in u_valid.g_copy[1].u_copy.
array set cells {0 {} 1 {} 2 {}}
set copy_area {0 0 0}
set widest 0
foreach modinst [$block getModInsts] {
  set module [$modinst getMaster]
  if {![regexp {^(cv_tmr_copy|cv_sync)(\$|$)} [$module getName]]} {
    continue
  }
  set path [string map {\\ {}} [$modinst getHierarchicalName]]
  if {![regexp {\[([0-9]+)\]\.[^./]+$} $path -> copy] || $copy > 2} {
    error "copy_regions: no copy index 0 to 2 at the end of $path"
  }
  foreach inst [$module getInsts] {
    set master [$inst getMaster]
    lappend cells($copy) $inst
    lset copy_area $copy [expr {[lindex $copy_area $copy] + [$master getWidth] * [$master getHeight]}]
    set widest [expr {max($widest, [$master getWidth])}]
  }
}
if {[llength $cells(0)] == 0} {
  puts "copy_regions: no triplicated register, no stripes"
  return
}

set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isCore] && ![$inst isFixed]} {
    set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
  }
}

# STRIPES
# Copy 0, 1 and 2 get column stripes that repeat across the core in that order, with a gap of at
# least COPY_DISTANCE_UM between neighbours, in which the voters and other cells are placed. A
# stripe holds its widest cell and two sites more, and its copy at 60 % of the average cell
# density of the core, because detailed placement could not place every copy flop of the voter
# in stripes sized at the average density. The number of
# periods is the largest whose gaps reach the target, and the width left over widens every gap.
# Stripes run the full core height, so that every register finds its copies near its own logic,
# unless the rest of the core would then be filled more than a quarter above the average. They
# are then cut short, copy 1 at the top and the others at the bottom.
set core [$block getCoreArea]
set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set site [[lindex [$block getRows] 0] getSite]
set site_width [$site getWidth]
set row_height [$site getHeight]
set largest [tcl::mathfunc::max {*}$copy_area]
set density [expr {double($cell_area) / $core_width / $core_height}]
set stripe_fill 0.6
# A small unit drawn on a sparse core (reset controller, arbiters, fill) still fills its stripes
# as a core at 35 % density would, or they would take the whole core.
set stripe_density [expr {$stripe_fill * max($density, 0.35)}]
set periods [expr {max(1, ($core_width + $target) / (3 * ($widest + 2 * $site_width + $target)))}]
while {1} {
  set stripe [expr {max(double($largest) / $core_height / $periods / $stripe_density,
    $widest + 2 * $site_width)}]
  set stripe [expr {int(ceil(double($stripe) / $site_width)) * $site_width}]
  set gap [expr {($core_width - 3 * $periods * $stripe) / (3 * $periods - 1)}]
  set gap [expr {($gap / $site_width) * $site_width}]
  if {$gap >= $target || $periods == 1} {
    break
  }
  incr periods -1
}
if {$gap <= 0} {
  error "copy_regions: [format %.2f [expr {double($stripe) / $dbu}]] um stripes do not fit\
    three times in the core"
}
set stripe_area [expr {3.0 * $periods * $stripe * $core_height}]
set copies_area [expr {double([tcl::mathop::+ {*}$copy_area])}]
set height $core_height
if {($cell_area - $copies_area) / ($core_width * $core_height - $stripe_area) > 1.25 * $density} {
  set rows [expr {int(ceil($largest / $stripe_density / $stripe / $periods / $row_height))}]
  set height [expr {min($core_height, $rows * $row_height)}]
}

# REGIONS
# The placers keep each copy inside its own stripes and every other cell outside them.
foreach copy {0 1 2} {
  set region [odb::dbRegion_create $block copy_$copy]
  set bottom [expr {$copy == 1 ? [$core yMax] - $height : [$core yMin]}]
  for {set period 0} {$period < $periods} {incr period} {
    set left [expr {[$core xMin] + (3 * $period + $copy) * ($stripe + $gap)}]
    odb::dbBox_create $region $left $bottom [expr {$left + $stripe}] [expr {$bottom + $height}]
  }
  set group [odb::dbGroup_create $region copy_$copy]
  foreach inst $cells($copy) {
    $group addInst $inst
  }
}
puts [format "copy_regions: %d periods of 3 stripes %.2f by %.2f um, %.2f um apart" \
  $periods [expr {double($stripe) / $dbu}] [expr {double($height) / $dbu}] \
  [expr {double($gap) / $dbu}]]
