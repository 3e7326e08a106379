# CLOCK
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# The DLL, the DMA engines and the configuration space register their side of
# every port on this clock. The maximum of 30% of the period leaves them time
# for clock-to-output and wiring. The minimum of 5% stands for their shortest
# clock-to-output and hold, so hold at the ports is checked once the clock tree
# is built.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] $data_outputs
set_output_delay -clock clk -min [expr {0.05 * $clock_period}] $data_outputs

# RESET
# The reset tree is not buffered before placement, so rst_n is taken out of
# timing until then. The layout puts it back once the tree is built and times
# it with these delays.
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] [get_ports rst_n]
set_false_path -from [get_ports rst_n]
