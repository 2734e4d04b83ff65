# Hacksaw-FTL timing constraints: one clock at 450 MHz, times in picoseconds (ASAP7 libraries)
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk_i]

# Ports see a fifth of the cycle outside the block, with separate maximum and minimum delays
set io_ports_in [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] $io_ports_in
set_input_delay -clock clk -min 20 $io_ports_in
set_output_delay -clock clk -max [expr {0.2 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is released synchronously outside the block, so it is timed as recovery and removal
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] [get_ports rst_ni]
set_input_delay -clock clk -min 20 [get_ports rst_ni]
