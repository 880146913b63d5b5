# CLOCK
# ASAP7 libraries are in picoseconds.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# The flops of the neighbouring blocks hang on the same clock tree, so they launch and capture late
# by their own insertion delay. The ports are timed against a virtual clock that carries this delay
# as source latency. 50 ps lies below the fast-corner insertion of our smallest routed tree (57 ps
# in the editor), which keeps input hold pessimistic at both corners.
create_clock -name io_clk -period $clock_period
set_clock_latency -source 50 [get_clocks io_clk]
set_clock_uncertainty 50 [all_clocks]

# PORTS
# The MACs and the AXI4-Lite master sit in the same clock domain next to the block.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

set_input_delay -clock io_clk -max 900 $inputs
set_input_delay -clock io_clk -min 100 $inputs
set_output_delay -clock io_clk -max 900 $outputs
set_output_delay -clock io_clk -min 0 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
