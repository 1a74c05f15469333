# Constraints of swl_flow for synthesis and layout
set period 3125
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# Every port is registered on the partner's side. Inputs change up to 900 ps
# after the edge and hold for at least 50 ps. Outputs must be at the partner
# 900 ps before its next edge and stay 20 ps after it for the partner's hold
# time, which the negative minimum delay asks for.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max 900 -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# Port drive and load
# The partner drives each input through a BUFx2, and each output carries
# 3 fF of wire and partner inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3 [all_outputs]

# rst_ni is asserted asynchronously and released through the reset
# synchronizer, so no path from the port has a relation to clk. Its
# assertion clears the flops of the stream and memory ports at once, whose
# partners are reset with the block, and reaches the APB answer and interrupt
# flops only at their data pins, which take it at the next edge. The false
# path overrides the delays that the port gets above with the others.
set_false_path -from [get_ports rst_ni]
