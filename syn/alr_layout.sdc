# Layout constraints of one unit: one 400 MHz clock, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max 500
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares launch and capture on the same edge, so the period jitter in the setup figure
# does not reach it. Hold keeps 20 ps for on-chip variation and for the skew that routing adds
# to the tree. With 50 ps here the fast corner wanted a hold buffer on most registers of a
# unit, although the tree's own skew was a few ps.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every port but the clock, reset included
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# The ports face registers of other units on the same balanced clock tree, so the port delays
# count from the clock's arrival at one register of this unit rather than from the ideal
# edge. Against the ideal edge the inputs of alr_ime missed hold by up to 130 ps at the slow
# corner, where the tree is 300 ps late.
set leaf [lindex [all_registers -clock_pins] 0]

set_input_delay -max $io_max -clock clk -reference_pin $leaf $inputs
set_input_delay -min $io_min -clock clk -reference_pin $leaf $inputs

# rst_ni reaches only the clear pins of the unit's own two-stage reset synchronizer, which
# takes its release at any time, so the port is not timed. The unit's reset tree starts at the
# synchronizer's last stage and is timed from there.
set_false_path -from [get_ports rst_ni]

set_output_delay -max $io_max -clock clk -reference_pin $leaf [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $leaf [all_outputs]
