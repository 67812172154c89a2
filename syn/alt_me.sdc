set clock_period 2083
set clock_insertion 100
set data_inputs [get_ports -filter "direction == input && name != clk" *]
set data_outputs [all_outputs]

create_clock -name clk -period $clock_period [get_ports clk]

# the tree's insertion delay, until the tree is built
set_clock_latency $clock_insertion [get_clocks clk]

# The neighbouring units hang on the same clock tree, so port delays count from the clock's
# arrival at one of this unit's registers, at each corner. Counted from the ideal clock, every
# input would reach its registers before their clock does and would be padded by hold repair.
set reference_pin [lindex [all_registers -clock_pins] 0]

# port budgets against the neighbouring units
set_input_delay -clock clk -reference_pin $reference_pin -max 625 $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max 625 $data_outputs

# One file serves both corners, so each minimum delay is the bound over the two. A neighbouring
# register launches no earlier than the fastest clock-to-output delay of the library's flops
# (32.2 ps at the fast corner, at the tables' least clock slew and load), and captures with a
# hold time of up to 36.7 ps (the slow corner, at a clock slew of 60 ps, which the layout check
# holds every tree to, and the tables' least data slew).
set_input_delay -clock clk -reference_pin $reference_pin -min 32 $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -min -37 $data_outputs

# A unit takes rst_n from the block's reset synchronizer, a register on clk, so its release is
# timed like any input. At the block's port rst_n reaches only that synchronizer, which needs no
# budget but meets this one.

# The reset nets are unbuffered until placement, so before then only data pins are timed. The
# layout removes this exception ahead of clock tree synthesis, so recovery and removal are signed off.
set_false_path -to [all_registers -async_pins]
