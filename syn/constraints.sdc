# CLOCK
# ASAP7 libraries are in picoseconds.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# The MACs and the AXI4-Lite master sit in the same clock domain next to the block.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

set_input_delay -clock clk -max 900 $inputs
set_input_delay -clock clk -min 100 $inputs
set_output_delay -clock clk -max 900 $outputs
set_output_delay -clock clk -min 0 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
