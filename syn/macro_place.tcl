# Trace buffer macros of the sink, side by side at the top of the core

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_top [expr {double([$core yMax]) / $dbu}]
set core_left [expr {double([$core xMin]) / $dbu}]

set srams {}
foreach inst [$block getInsts] {
  if {[string match RM_IHPSG13_* [[$inst getMaster] getName]]} {
    lappend srams [$inst getName]
  }
}
set srams [lsort $srams]
if {[llength $srams] != 2} {
  error "expected two trace buffer macros, found [llength $srams]"
}

# Both macros are 784.48 um by 626.7 um. Every signal pin lies on a
# multiple of 0.42 um from the macro origin, so x is kept on a 3.36 um grid
# (Metal2 track and site width) and y on the 3.78 um row grid.
set width 784.48
set height 626.7
# The gap between the macros keeps one TopMetal1 stripe of the core grid, so
# the cell rows left in it are powered (a 40 um gap left them unconnected).
set gap 80.0
set y [expr {floor(($core_top - 20.0 - $height) / 3.78) * 3.78}]
set x [expr {ceil(($core_left + 20.0) / 3.36) * 3.36}]
foreach name $srams {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set x [expr {ceil(($x + $width + $gap) / 3.36) * 3.36}]
}
