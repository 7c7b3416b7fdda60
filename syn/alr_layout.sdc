# Layout constraints of one unit: one 400 MHz clock, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max 500
set input_min 200
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Every port but the clock, reset included
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# Inside the encoder each unit's rst_ni comes from the register of the reset synchronizer, so
# its release is timed here like any data input. The flow buffers the reset net, which
# synthesis leaves unbuffered and takes off timing (syn/alr_venc.sdc).
set_input_delay -max $io_max -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# An input is launched by a register of another unit, whose clock comes from the same
# balanced tree and so arrives about as late as this unit's own (180 to 280 ps in alr_ime).
# The earliest change is therefore taken at 200 ps. Against a launch at the ideal edge the
# flow put 34,000 hold buffers on the inputs of alr_ime and still missed hold.
set_input_delay -min $input_min -clock clk $inputs
