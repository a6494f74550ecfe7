# Iisalmi-J2K timing constraints (units of the ASAP7 libraries: ps)

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Hold checks launch and capture on the same edge, so clock jitter cancels there and only a
# small skew margin is kept. A 50 ps hold margin made every flop need delay buffers.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets: the peers of every port are flops on this clock tree, so the budgets are given on
# a virtual clock that the layout aligns with the tree. Against the ideal clock, every input path
# needed the whole tree latency in hold buffers, which then cost setup time.
# The data inputs are every input but the clock and the reset, rather than a list of top-level
# names, because the layout also takes each unit alone from this file.
create_clock -name clk_io -period $clk_period
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 10 [get_clocks clk_io]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk_io -max 600 $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -max 600 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

# Reset budgets
set_input_delay -clock clk_io -max 600 [get_ports rst_n]
set_input_delay -clock clk_io -min 50 [get_ports rst_n]

# At the top level the port reset reaches only the synchronizer, whose first flop is allowed to
# go metastable, so it is cut there. A unit taken alone has no synchronizer, and its rst_n port
# keeps its budgets.
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Before placement the reset is one unbuffered net to every flop, so its recovery to the
# asynchronous pins is no logic path to pipeline. Synthesis sets IJ2_BEFORE_PLACEMENT and leaves
# these checks out, and the layout times them on the buffered tree. Uses of the reset as data,
# such as ready outputs held low in reset, stay timed.
if {[info exists ::env(IJ2_BEFORE_PLACEMENT)]} {
  set_false_path -to [all_registers -async_pins]
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Keep the three copies of every voted register, because they share D, clock and reset and
# would otherwise be merged, leaving the voter a wire.
set_dont_touch [get_cells -hierarchical *copy_a_q*]
set_dont_touch [get_cells -hierarchical *copy_b_q*]
set_dont_touch [get_cells -hierarchical *copy_c_q*]
