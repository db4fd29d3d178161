set clk_period 3000
set clk_uncertainty 50
set input_max [expr {$clk_period * 0.30}]
set output_max [expr {$clk_period * 0.30}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# PORT DELAYS
# The maximum delays count from the clock edge at the clock port, which the virtual clock
# clk_port stands for. Every flop of the block hangs on one balanced clock tree, so the
# minimum delays count from the clock's arrival at a flop of this unit instead, which the
# propagated clock gives at each corner. An input may change from that arrival on and an
# output must hold until it, so the hold of a path from one unit to another is checked
# once, in the unit that receives it. The output minimum takes back the clock uncertainty,
# which the receiving unit's input check already counts. The two kinds of delay are set on
# different clocks, because a port keeps one reference pin for both kinds on one clock.
create_clock -name clk_port -period $clk_period
set_clock_uncertainty $clk_uncertainty [get_clocks clk_port]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_port $inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]

set reference_clock_pin [lindex [all_registers -rise_clock clk -clock_pins] 0]
if { $reference_clock_pin eq "" } {
  error "no rising-edge register for the port minimum delays"
}
set_input_delay -min 0 -clock clk -reference_pin $reference_clock_pin -add_delay $inputs
set_output_delay -min $clk_uncertainty -clock clk -reference_pin $reference_clock_pin \
  -add_delay [all_outputs]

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
