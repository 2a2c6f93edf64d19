# CLOCK
# 425 MHz, in the picoseconds of the ASAP7 libraries.
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# INPUT DELAYS
# Every input comes from a register of the link partner across a channel. The maximum
# allows 700 ps for its clock to output and the wire. The minimum of 40 ps is a fast
# clock to output with no wire, which keeps hold checked on every input.
set_input_delay -max 700 -clock clk $data_inputs
set_input_delay -min 40 -clock clk $data_inputs

# OUTPUT DELAYS
# The maximum leaves 700 ps for the wire and the setup of the partner register. The
# minimum of -20 ps is that register's hold time with no wire delay.
set_output_delay -max 700 -clock clk $data_outputs
set_output_delay -min -20 -clock clk $data_outputs

# rst_n is a synchronous reset, so it keeps the input delays above and is timed as a data
# pin. There are no false paths or multicycle paths.
