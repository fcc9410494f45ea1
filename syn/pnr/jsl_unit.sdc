# Single clock, in picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# REFERENCE OF THE PORT DELAYS
# The neighbouring units see the clock through a tree like this unit's own, so once the netlist
# has flops the port delays count from the clock at one of them. Without this, every input
# would miss hold by the whole insertion delay after the clock tree is built.
set reference {}
catch {
  foreach cell [all_registers -edge_triggered -cells] {
    if {[string match DFF* [get_property $cell ref_name]]} {
      set reference [list -reference_pin [get_pins [get_full_name $cell]/CLK]]
      break
    }
  }
}

# PORT BUDGETS
# The neighbouring units register their side, so a third of the period goes to the outside
# on every port. The minimum delays keep hold checked at the ports.
set budget [expr {$clk_period * 0.33}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk {*}$reference -max $budget $data_inputs
set_input_delay -clock clk {*}$reference -min 20 $data_inputs
set_input_delay -clock clk {*}$reference -max $budget [get_ports rst_n]
set_input_delay -clock clk {*}$reference -min 20 [get_ports rst_n]
set_output_delay -clock clk {*}$reference -max $budget [all_outputs]
set_output_delay -clock clk {*}$reference -min 20 [all_outputs]
set_load 2.0 [all_outputs]

# The reset drives every register through one net until placement buffers it, so its paths
# are left out until then. The floorplan hook lifts this exception.
set_false_path -from [get_ports rst_n]
