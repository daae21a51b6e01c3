# Reference pins of the port budgets, after clock tree synthesis

# nh_top.sdc counts every port budget from the clock at one flop, which is
# arbitrary until the tree exists. Inside nh_top the flop beyond a port may sit
# anywhere in the tree, so we bound it by our own earliest and latest flops.
# Input hold and output setup count from the earliest flop, input setup and
# output hold from the latest. The budgets are those of nh_top.sdc. Macro clock
# pins are left out, because the ports face flops.

set block [ord::get_db_block]

set early_pin ""
set late_pin ""
set flops 0
foreach pin [all_registers -edge_triggered -clock_pins] {
  set inst [$block findInst [get_full_name [get_property $pin instance]]]
  if { $inst eq "NULL" || [[$inst getMaster] isBlock] } {
    continue
  }
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if { $early_pin eq "" || $early < $early_time } {
    set early_pin $pin
    set early_time $early
  }
  if { $late_pin eq "" || $late > $late_time } {
    set late_pin $pin
    set late_time $late
  }
  incr flops
}

if { $flops == 0 } {
  puts "port_reference: no flop on clk, the budgets stay as nh_top.sdc has them"
} else {
  set data_inputs [all_inputs -no_clocks]
  set_input_delay -min 50 -clock clk -reference_pin $early_pin $data_inputs
  set_input_delay -max 500 -clock clk -reference_pin $late_pin $data_inputs
  set_output_delay -max 500 -clock clk -reference_pin $early_pin [all_outputs]
  set_output_delay -min -20 -clock clk -reference_pin $late_pin [all_outputs]
  puts [format "port_reference: %d flops, earliest %s at %.1f ps, latest %s at %.1f ps" \
    $flops [get_full_name $early_pin] $early_time [get_full_name $late_pin] $late_time]
}
