source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# extracted parasitics only, because an estimate would hide a routing detour
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "no extracted parasitics in $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

puts "== area"
report_design_area

set block [ord::get_db_block]
set cells 0
set physical 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isCoreAutoPlaceable] && ![[$inst getMaster] isFiller]
       && ![string match TAPCELL* [[$inst getMaster] getName]]
       && ![string match DECAP* [[$inst getMaster] getName]] } {
    incr cells
  } else {
    incr physical
  }
}
puts "== cells"
puts "logic cells $cells"
puts "physical cells $physical"

# a net needs wires once it joins two or more pins
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] != "NULL" } {
    incr routed
  } else {
    puts "unrouted [$net getName]"
  }
}
puts "== nets"
puts "signal nets $nets"
puts "routed nets $routed"

foreach corner $::env(CORNERS) {
  puts "== corner $corner"
  puts "setup slack [sta::worst_slack -max -scene $corner]"
  puts "hold slack [sta::worst_slack -min -scene $corner]"
}

puts "== worst setup path"
report_checks -path_delay max -format full -digits 1
puts "== worst hold path"
report_checks -path_delay min -format full -digits 1

puts "== ports"
foreach port [all_inputs] {
  puts "input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts "output [get_full_name $port]"
}
write_sdc -no_timestamp $::env(PNR_SDC_OUT)
puts "== end"
