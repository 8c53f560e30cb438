set clk_period 1739
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# port budgets of the SoC side, in ps
set input_max 520
set input_min 50
set output_max 520
set output_min 0
# Ports of a unit top or sub-unit face registers of the neighbouring units, not the SoC, so their
# maximum delays are a clock-to-output and a short wire (ALS_PORT_MAX) instead of the SoC budget.
if {[info exists ::env(ALS_PORT_MAX)] && $::env(ALS_PORT_MAX) ne ""} {
  set input_max $::env(ALS_PORT_MAX)
  set output_max $::env(ALS_PORT_MAX)
}

set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Recovery and removal checks are dropped before placement, because the synchronized reset reaches
# every flop unbuffered and its fanout delay means nothing until the reset tree is built. A layout
# run sets ALS_TIME_RESETS to 1 to time them.
if {![info exists ::env(ALS_TIME_RESETS)] || $::env(ALS_TIME_RESETS) != 1} {
  set reset_pins [get_pins -quiet -hierarchical -filter "name == RESETN || name == SETN"]
  if {[llength $reset_pins] > 0} {
    set_false_path -to $reset_pins
  }
}
