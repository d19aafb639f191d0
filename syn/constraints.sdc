# Pungwe-CBT timing constraints (ASAP7 units: ps)

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Budget a third of the period to the logic around the block
set_input_delay -clock clk -max 620 $data_inputs
set_input_delay -clock clk -min 40 $data_inputs
set_output_delay -clock clk -max 620 [all_outputs]
set_output_delay -clock clk -min 40 [all_outputs]

# The reset is asynchronous and released through the synchronizer, so its
# paths are not timed. It takes the same delays as the data inputs.
set_input_delay -clock clk -max 620 [get_ports rst_n]
set_input_delay -clock clk -min 40 [get_ports rst_n]
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
