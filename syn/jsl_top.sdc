# Single clock for the streams, the host ports and the logic, in picoseconds.

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the MAC, the host fabric and the APB bridge register their
# side, so a third of the period is given to the outside world on every port.
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] $inputs
set_input_delay -clock clk -min 20 $inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is registered at every flop; it gets the same budget as data.
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] [get_ports rst_n]
set_input_delay -clock clk -min 20 [get_ports rst_n]

set_load 2.0 [all_outputs]
