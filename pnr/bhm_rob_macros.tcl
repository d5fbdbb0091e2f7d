# two columns of four register files at the sides of the core, pins facing
# inward, as the placer's own arrangements left the router with spacing
# faults on the pins of some of them
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set master [[$block findInst {u_data.g_rf128.g_macro[0].u_macro}] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

# x on the 0.054 um site grid, y on 2.16 um, which keeps the pins on M4 tracks
set site 0.054
set step 2.16
set left [expr {ceil(($core_left + $halo_x) / $site) * $site}]
# The right column's pins lie on its left edge, and the router closed them only with
# that edge on an M5 track (0.012 um past a multiple of 0.048 um). On other site
# positions it left M4 spacing and end-of-line faults at every pin, so the column
# keeps to the positions that are on both grids, 0.432 um apart.
set pin_grid 0.432
set pin_offset 0.108
set right [expr {floor(($core_right - $halo_x - $width - $pin_offset) / $pin_grid) * $pin_grid + $pin_offset}]
set bottom [expr {ceil(($core_bottom + $halo_y) / $step) * $step}]
set pitch [expr {ceil(($height + 2 * $halo_y) / $step) * $step}]

for {set row 0} {$row < 4} {incr row} {
  set y [format %.3f [expr {$bottom + $row * $pitch}]]
  place_macro -macro_name "u_data.g_rf128.g_macro\[$row\].u_macro" \
    -location [list [format %.3f $left] $y] -orientation MY
  place_macro -macro_name "u_data.g_rf128.g_macro\[[expr {$row + 4}]\].u_macro" \
    -location [list [format %.3f $right] $y] -orientation R0
}
