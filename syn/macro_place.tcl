# Rows are paired back to back, so every macro has its pin edge (the bottom
# edge in R0) facing a standard cell band and no channel is needed between a
# macro back and the next pin edge. From the bottom: single row facing up,
# two back-to-back pairs, single row facing down.
set macro_master RM_IHPSG13_2P_256x32_c2_bm_bist
set edge_gap 20.0
set column_gap 40.0
set row_orients {MX R0 MX R0 MX R0}

# MACROS
set block [ord::get_db_block]
set macro_names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] == $macro_master} {
    lappend macro_names [$inst getName]
  }
}
set macro_names [lsort -dictionary $macro_names]
if {[llength $macro_names] != 12} {
  error "expected 12 $macro_master macros, found [llength $macro_names]"
}

# GEOMETRY
set master [[ord::get_db] findMaster $macro_master]
set macro_width [ord::dbu_to_microns [$master getWidth]]
set macro_height [ord::dbu_to_microns [$master getHeight]]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_x1 [ord::dbu_to_microns [$core xMax]]
set core_y1 [ord::dbu_to_microns [$core yMax]]
set band_height [expr {($core_y1 - $core_y0 - 2 * $edge_gap - 6 * $macro_height) / 3.0}]
if {$band_height < 100.0} {
  error "core too short for six macro rows: band height $band_height um"
}

set center_x [expr {($core_x0 + $core_x1) / 2.0}]
set column_x [list [expr {$center_x - $column_gap / 2.0 - $macro_width}] \
  [expr {$center_x + $column_gap / 2.0}]]
set row_y {}
set y [expr {$core_y0 + $edge_gap}]
foreach row {0 1 2 3 4 5} {
  lappend row_y $y
  set y [expr {$y + $macro_height}]
  if {$row % 2 == 0} {
    set y [expr {$y + $band_height}]
  }
}

# PLACEMENT
# Line RAM macros fill the lower four rows, the reorder buffer the top two
set index 0
foreach name $macro_names {
  set row [expr {$index / 2}]
  set column [expr {$index % 2}]
  place_macro -macro_name $name \
    -location [list [lindex $column_x $column] [lindex $row_y $row]] \
    -orientation [lindex $row_orients $row]
  incr index
}

# Rows stop short of every macro, so the pin edges keep a free strip for
# the router's access to the Metal2 pins.
cut_rows -halo_width_x 10 -halo_width_y 10
