set platform $env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*SS*.lib*] { read_liberty $lib }
foreach macro $env(MACROS) {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_db $env(ODB)
read_sdc $env(SDC)

# before placement the reset tree is unbuffered, so only data pins are timed
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# the synchronized reset also gates a few ready outputs; its net has no buffer tree before
# placement, so its paths are left to the placed timing
set_false_path -from [get_cells -hierarchical *rst_sync*]

# the reset net has no buffer tree before placement, and its slew (9.5 ns at full size) still passes
# through the false paths above into the ready it gates, so the driver of the widest net behind the
# synchronizer is given the library limit of 320 ps that placement enforces on every net
set sync_outputs [get_pins -of_objects [get_cells -hierarchical *rst_sync*] -filter "direction==output"]
set sync_loads [get_pins -of_objects [get_nets -of_objects $sync_outputs] -filter "direction==input"]
set reset_driver {}
set reset_fanout 0
foreach pin [get_pins -of_objects [get_cells -of_objects $sync_loads] -filter "direction==output"] {
  set fanout [llength [get_pins -of_objects [get_nets -of_objects $pin]]]
  if {$fanout > $reset_fanout} {
    set reset_driver $pin
    set reset_fanout $fanout
  }
}
if {$reset_fanout < 1000} { error "no reset net driver found behind the synchronizer" }
set_assigned_transition 320 $reset_driver

puts "== area"
report_design_area
puts "== cells"
puts [llength [get_cells -hierarchical *]]
# leaf cells by the top-level instance that holds them, with generate indexes merged
set units [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set name [$inst getName]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "top level" : [string range $name 0 [expr {$slash - 1}]]}]
  regsub -all {g_\w+\\?\[\d+\\?\]\.} $unit {} unit
  dict incr units $unit
}
puts "== cells by unit"
foreach {unit count} [lsort -stride 2 -index 1 -integer -decreasing $units] {
  puts "$count $unit"
}
puts "== worst setup slack"
report_worst_slack -max
puts "== worst hold slack"
report_worst_slack -min
puts "== paths"
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -fields {fanout} -digits 0
