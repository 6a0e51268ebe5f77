# asap7 time unit is the picosecond
set clk_period 2780

create_clock -name clk -period $clk_period [get_ports clk_i]

set clk_port [get_ports clk_i]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_outputs [all_outputs]

# port environment
# a buffer of the library's smallest usable size drives every input
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
# four buffer inputs of load on every output, the same load abc is given
set_load 3.898 $data_outputs

# input delays
# The flops that launch a unit's inputs sit in ckd_top on a clock tree built to the same insertion
# delay as the unit's own, so the delays count from the clock at one of the unit's flops instead of
# the ideal clock. After clock tree synthesis the launch then follows the tree at each corner, and the
# short paths from the inputs need hold buffers only for the skew between sinks, not for the whole
# insertion delay. Before the tree is built the pin sees the ideal clock.
# a standard-cell flop, because the RAM macros sit on a shorter branch of the tree
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set launch_pin $pin
    break
  }
}
# max: the interconnect launches from its own flops and spends up to 30% of the period on clock-to-q and wiring
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $launch_pin $data_inputs
# min: the fastest launch is a bare clock-to-q of about 50 ps with no wire, which sets the hold margin at the first flop
set_input_delay -min 50 -clock clk -reference_pin $launch_pin $data_inputs

# output delays
# max: the interconnect needs up to 30% of the period for wiring and the setup of its capture flop
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $data_outputs
# min: the capture flop's hold time of about 20 ps, with no wire delay credited
set_output_delay -min -20 -clock clk $data_outputs

# reset
# In ckd_top, rst_ni reaches only the asynchronous clear of the two-flop reset
# synchronizer, whose release is retimed to clk, so the port has no timed
# relation to the clock. A unit's rst_ni is driven by that synchronizer's flop
# instead, so it keeps the input delays of a flop launch set above, and its
# recovery and removal checks are timed.
if { $::env(DESIGN_NAME) == "ckd_top" } {
  set_false_path -from [get_ports rst_ni]
}
