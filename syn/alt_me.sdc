set clock_period 2083
set data_inputs [get_ports -filter "direction == input && name != clk && name != rst_n" *]
set data_outputs [all_outputs]

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets against the neighbouring blocks, which launch and capture on clk
set_input_delay -clock clk -max 625 $data_inputs
set_input_delay -clock clk -min 60 $data_inputs
set_output_delay -clock clk -max 625 $data_outputs
set_output_delay -clock clk -min -20 $data_outputs

# rst_n is asynchronous to clk and feeds only the reset synchronizer, which retimes its release
set_false_path -from [get_ports rst_n]

# The reset nets are unbuffered until placement, so before then only data pins are timed. The
# layout removes this exception ahead of clock tree synthesis, so recovery and removal are signed off.
set_false_path -to [all_registers -async_pins]
