# payload macros of dorl_trk_req, by instance prefix and centre as a fraction of the core
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_w [expr {[ord::dbu_to_microns [$core xMax]] - $core_x}]
set core_h [expr {[ord::dbu_to_microns [$core yMax]] - $core_y}]

set spots {
  u_pay_mreq {0.22 0.30}
  u_pay_nreq {0.50 0.30}
  u_pay_tp {0.78 0.30}
  u_pay_dop {0.33 0.72}
  u_victim_dop {0.67 0.72}
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  set prefix [lindex [split $name .] 0]
  if {![dict exists $spots $prefix]} {
    error "trk_req_macros: no spot for macro $name"
  }
  lassign [dict get $spots $prefix] fraction_x fraction_y
  set x [expr {$core_x + $fraction_x * $core_w - [ord::dbu_to_microns [$master getWidth]] / 2.0}]
  set y [expr {$core_y + $fraction_y * $core_h - [ord::dbu_to_microns [$master getHeight]] / 2.0}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
}
