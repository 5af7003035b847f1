# One 64 MHz clock
create_clock -name clk -period 15.625 [get_ports clk_i]

set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max 4.0 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 4.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# The reset input is asynchronous and enters through the synchronizer, whose output is timed.
set_false_path -from [get_ports rst_ni]
