# Timing constraints for nh_top and its units, in ps (the unit of the ASAP7 cells)

set clock_period 2500

# Clock
#
# A unit without i_clk (a combinational library block) gets a virtual clock of
# the same period, so that its port budgets still apply.
if {[llength [get_ports -quiet i_clk]] > 0} {
  create_clock -name clk -period $clock_period [get_ports i_clk]
} else {
  create_clock -name clk -period $clock_period
}

# Jitter and the skew left after clock tree synthesis
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
#
# Every port faces a flop on the same clock behind a short wire, and inside
# nh_top that flop hangs on the same clock tree as ours. The budgets therefore
# count from the clock at one of our own flops (the reference pin), which
# arrives after the tree's insertion delay at each corner, and not from the
# clock's source. Before the tree is built the clock is ideal and the
# reference pin sees the plain edge.
set data_inputs [all_inputs -no_clocks]
set far_clock [lindex [all_registers -edge_triggered -clock_pins] 0]
if {[llength $far_clock] > 0} {
  set port_clock [list -clock clk -reference_pin $far_clock]
} else {
  set port_clock [list -clock clk]
}

# Inputs: the far flop's clock-to-q and the wire take at most a fifth of the period and at least 50 ps
set_input_delay -max 500 {*}$port_clock $data_inputs
set_input_delay -min 50 {*}$port_clock $data_inputs

# Outputs: the far flop's setup and the wire take at most a fifth of the period, and its hold needs 20 ps
set_output_delay -max 500 {*}$port_clock [all_outputs]
set_output_delay -min -20 {*}$port_clock [all_outputs]

# Port drive and load
#
# The far side drives through a two-fold buffer and loads an output with about
# four gate inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Timing exceptions
#
# None. Every path is timed at the full clock.
