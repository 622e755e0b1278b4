# A timing model has no LEF view, so its master is made from the pins of the model's one cell.
set cell [get_name [lindex [get_lib_cells [file rootname [file tail $model]]/*] 0]]
set master [odb::dbMaster_create [lindex [[ord::get_db] getLibs] 0] $cell]
$master setType BLOCK
foreach port [get_lib_pins $cell/*] {
  if {[$port has_members]} { continue }
  set io [expr {[get_property $port direction] eq "input" ? "INPUT" : "OUTPUT"}]
  odb::dbMTerm_create $master [get_property $port name] $io SIGNAL
}
$master setFrozen
read_liberty $model
