# One clock for the engine, both AXI ports, the streams and APB
set period 3125
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Every port is registered on the partner's side with a share of the period
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max 900 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# rst_ni is asynchronous and is released through the reset synchronizer, so
# its only timed arrival is at the synchronizer's own flops
set_false_path -from [get_ports rst_ni]
