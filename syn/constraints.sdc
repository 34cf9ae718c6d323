# Murdo-COE block constraints, 533 MHz

set clk_period 1876

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Budget a third of the cycle (625 ps) outside the block on each side of a
# unit boundary: a neighbour's flop, its output logic and the top-level wire
# ahead of an input, and the receiving unit's input logic and setup time
# after an output. The block keeps the other two thirds for in-to-register
# and register-to-out paths.
set_input_delay -max 625 -clock clk $data_inputs
set_output_delay -max 625 -clock clk [all_outputs]

# Allow no time on the hold side: a neighbour's flop may drive an input
# directly, and its clock-to-output time is left as margin.
set_input_delay -min 0 -clock clk $data_inputs

# Require outputs to hold 20 ps past the edge, covering the hold time of a
# receiving flop placed right at the port.
set_output_delay -min -20 -clock clk [all_outputs]

# Drive inputs from an X2 buffer and load outputs with four buffer inputs,
# the platform's usual synthesis assumptions.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
