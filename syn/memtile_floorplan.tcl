# Macro placement and pin regions of the memory tile

set block [ord::get_db_block]
set core [$block getCoreArea]
set site [[lindex [$block getRows] 0] getSite]
set site_width [$site getWidth]

# Macros stand on multiples of eight rows (2.16 um), where the M4 pins of an
# upright macro also fall on the M4 tracks, so the snap in place_macro leaves
# it where we put it. The pins of a macro turned upside down miss the tracks,
# and the snap lifts it by 32 nm. A channel of 11 um keeps about 7 um of rows
# inside the row halos.
set row_step [expr {8 * [$site getHeight]}]
set channel [expr {204 * $site_width}]
set back_gap [expr {20 * $site_width}]

proc fm_sites { length } {
  upvar site_width site_width
  return [expr {(($length + $site_width - 1) / $site_width) * $site_width}]
}

proc fm_place { name x y orientation } {
  place_macro -macro_name $name -location [list [ord::dbu_to_microns $x] \
    [ord::dbu_to_microns $y]] -orientation $orientation
}

proc fm_ram { bank row column } {
  return "u_l2.g_bank\\\[$bank\\\].u_bank.g_2048x39.g_row\\\[$row\\\].g_column\\\[$column\\\].u_macro"
}

proc fm_regfile { row column } {
  return "u_bridge.u_reorder_buffer.g_128x64.g_row\\\[$row\\\].g_column\\\[$column\\\].u_macro"
}

# Tier geometry
# Banks 0 and 1 stand on the bottom of the core and banks 2 and 3 hang from
# the top, leaving the logic a stripe across the middle
set ram [[$block findInst [fm_ram 0 0 0]] getMaster]
set ram_width [fm_sites [$ram getWidth]]
set pair_pitch [expr {2 * $ram_width + $channel + $back_gap}]
set tier_width [expr {8 * $pair_pitch - $back_gap}]
set tier_pitch [expr {(([$ram getHeight] + $row_step - 1) / $row_step) * $row_step}]
set left [expr {[$core xMin] + (([$core dx] - $tier_width) / 2 / $site_width) * $site_width}]
set top_tier [expr {[$core yMin] + (([$core dy] - [$ram getHeight]) / $row_step) * $row_step}]
set tier_y [list [$core yMin] [expr {[$core yMin] + $tier_pitch}] \
  [expr {$top_tier - $tier_pitch}] $top_tier]

# L2 banks
# A macro has all its pins on one long edge, so the left macro of each pair
# is mirrored and the two face each other across a channel. The channels of
# the two tiers of a half line up and open into the stripe.
#
# The clock, enable and address pins sit at the top end of that edge. The
# upper two tiers are turned upside down so that these pins face the stripe
# in every tier, which halves the clock's reach into the tiers and keeps the
# macro clock pins close to the flops' insertion delay.
set orientations {{MY R0} {MY R0} {R180 MX} {R180 MX}}
for { set bank 0 } { $bank < 4 } { incr bank } {
  set y [lindex $tier_y $bank]
  lassign [lindex $orientations $bank] left_orientation right_orientation
  for { set column 0 } { $column < 4 } { incr column } {
    for { set half 0 } { $half < 2 } { incr half } {
      set x [expr {$left + (2 * $column + $half) * $pair_pitch}]
      fm_place [fm_ram $bank [expr {2 * $half}] $column] $x $y $left_orientation
      fm_place [fm_ram $bank [expr {2 * $half + 1}] $column] \
        [expr {$x + $ram_width + $channel}] $y $right_orientation
    }
  }
}

# Reorder buffer
# Each row is a back-to-back pair with its pins facing along the stripe. It
# hangs under the upper tiers where two pairs meet back to back, so that it
# covers no channel.
set regfile [[$block findInst [fm_regfile 0 0]] getMaster]
set regfile_drop [expr {(([$regfile getHeight] + $row_step - 1) / $row_step + 1) * $row_step}]
for { set row 0 } { $row < 2 } { incr row } {
  set joint [expr {$left + (3 + 2 * $row) * $pair_pitch - $back_gap}]
  set y [expr {[lindex $tier_y 2] - $regfile_drop}]
  fm_place [fm_regfile $row 0] [expr {$joint - [fm_sites [$regfile getWidth]]}] $y R0
  fm_place [fm_regfile $row 1] [expr {$joint + $back_gap}] $y MY
}

# Pin regions
# The AXI port leaves from the left end of the stripe, and the link to router
# (0,0) and the other ports from the right end, so that no pin lands beside
# a macro
set stripe_low [ord::dbu_to_microns [expr {[lindex $tier_y 1] + [$ram getHeight] + $row_step}]]
set stripe_high [ord::dbu_to_microns [expr {[lindex $tier_y 2] - $row_step}]]
set other_pins {}
foreach bterm [$block getBTerms] {
  if { ![string match {[io]_axi_*} [$bterm getName]] } {
    lappend other_pins [$bterm getName]
  }
}
set_io_pin_constraint -pin_names {i_axi_* o_axi_*} -region left:$stripe_low-$stripe_high
set_io_pin_constraint -pin_names $other_pins -region right:$stripe_low-$stripe_high
