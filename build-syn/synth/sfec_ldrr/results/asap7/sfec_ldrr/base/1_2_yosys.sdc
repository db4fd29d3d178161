set clk_period 3000
set input_max [expr {$clk_period * 0.30}]
# The driving flops sit on the same clock tree, so an input's earliest change follows
# the tree's insertion delay (about 0.45 ns at 32 lanes) rather than the clock port.
set input_min 500
set output_max [expr {$clk_period * 0.30}]
set output_min 20

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# MACRO HOLD MARGIN
# Hold is repaired with 30 ps more uncertainty at the macro clock pins, and the corner
# check after routing takes it off again. The flow repairs hold on global-route
# parasitics, and detailed routing then took up to 20 ps from the address and enable
# pins of the register files in sfec_host. A margin on every endpoint instead stopped
# clock-tree synthesis of sfec_tbcrc_enc at the resizer's buffer limit.
set macro_clocks [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"] \
  -filter "name =~ *clk"]
if { [llength $macro_clocks] > 0 } {
  set_clock_uncertainty -hold 80 $macro_clocks
}
