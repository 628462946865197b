# =============================================================================
# rxfrm_blocks.tcl : places the six framer parts in the framer shell
# =============================================================================

# A block pin lies on the tracks of its own die, so a block is placed at a
# multiple of the common period of the M4 to M7 tracks and of the site (x)
# or row (y). It is placed exactly, because the macro placer refuses blocks
# whose pins it cannot put on the tracks of M4.
set grid_x 1.728
set grid_y 8.64

# Room for the wires that leave the block pins (um). The edges beyond the
# shifter and the word gearbox take the output registers and most of the
# unit pins, so they get the widest margin. Some 13,000 nets cross the gap
# below the shifter, and global routing ran out of tracks there with a
# channel of 20 um as with 60 um. The pins of the parts are placed by their
# own runs, around all four edges, so this plan does not route yet.
set channel       60.0
set margin_input  40.0
set margin_output 80.0

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
set core_left   [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right  [expr {double([$core xMax]) / $dbu}]
set core_top    [expr {double([$core yMax]) / $dbu}]

# =============================================================================
# Block sizes
# =============================================================================
set names {u_corr u_find u_lock u_shift u_pilot u_words}

foreach name $names {
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    utl::error FLW 1 "rxfrm_blocks: no block $name in [$block getName]"
  }
  set master [$inst getMaster]
  set width($name)  [expr {double([$master getWidth]) / $dbu}]
  set height($name) [expr {double([$master getHeight]) / $dbu}]
}

proc snap {value pitch} {
  return [format %.3f [expr {ceil($value / $pitch - 1e-6) * $pitch}]]
}

proc snap_down {value pitch} {
  return [format %.3f [expr {floor($value / $pitch + 1e-6) * $pitch}]]
}

proc put {name x y} {
  global grid_x grid_y
  place_macro -macro_name $name -location [list [snap $x $grid_x] [snap $y $grid_y]] -orientation R0 -exact
}

# =============================================================================
# Placement
# =============================================================================
# The correlator fills the lower left, with the finder and the lock to its
# right along the bottom edge. The shifter takes the upper right, the word
# gearbox sits below it, and the pilot check to its left.
set left   [expr {$core_left + $margin_input}]
set bottom [expr {$core_bottom + $margin_input}]

put u_corr $left $bottom
set corr_right [expr {$left + $width(u_corr)}]

put u_find [expr {$corr_right + $channel}] $bottom
put u_lock [expr {$corr_right + $channel}] [expr {$bottom + $height(u_find) + $channel}]

set shift_x [snap_down [expr {$core_right - $margin_output - $width(u_shift)}] $grid_x]
set shift_y [snap_down [expr {$core_top - $margin_output - $height(u_shift)}] $grid_y]
put u_shift $shift_x $shift_y

set words_x [snap_down [expr {$core_right - $margin_output - $width(u_words)}] $grid_x]
set words_y [snap_down [expr {$shift_y - $channel - $height(u_words)}] $grid_y]
put u_words $words_x $words_y

put u_pilot [expr {$shift_x - $channel - $width(u_pilot)}] [expr {$shift_y + $channel}]

# =============================================================================
# Checks
# =============================================================================
# Blocks that overlap each other or leave the core mean that the die is too
# small for this plan, so the run stops here.
foreach name $names {
  set box [[$block findInst $name] getBBox]
  set x0($name) [$box xMin]
  set y0($name) [$box yMin]
  set x1($name) [$box xMax]
  set y1($name) [$box yMax]
  if {$x0($name) < [$core xMin] || $y0($name) < [$core yMin] ||
      $x1($name) > [$core xMax] || $y1($name) > [$core yMax]} {
    utl::error FLW 2 "rxfrm_blocks: $name lies outside the core"
  }
  puts "rxfrm_blocks: $name at [expr {double($x0($name)) / $dbu}] [expr {double($y0($name)) / $dbu}],\
    $width($name) x $height($name) um"
}
foreach first $names {
  foreach second $names {
    if {$first >= $second} {
      continue
    }
    if {$x0($first) < $x1($second) && $x0($second) < $x1($first) &&
        $y0($first) < $y1($second) && $y0($second) < $y1($first)} {
      utl::error FLW 3 "rxfrm_blocks: $first overlaps $second"
    }
  }
}
