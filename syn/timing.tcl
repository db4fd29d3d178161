source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# RESET
# The reset reaches every flop as one net, so its paths are left out of the mapped netlist's
# figures and timed once the electrical repair below has buffered the net. They start 300 ps
# later than the other inputs, which leaves room for the wires of a tree across the die that
# the wire-load model does not see.
set reset_input_max 1200
set_false_path -from [get_ports rst_n]

# MAPPED NETLIST
check_setup -verbose
report_design_area
puts "mapped netlist:"
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_checks -scenes WC -path_delay max -group_path_count 20 -format end -digits 1
report_checks -scenes WC -path_delay max -group_path_count 2 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1

# ELECTRICAL REPAIR
# Yosys leaves some single gates driving dozens of macro pins. Sizing and buffering
# them here, as placement would, keeps those slews out of the logic-depth figures.
repair_design
unset_path_exceptions -from [get_ports rst_n]
set_input_delay -max $reset_input_max -clock clk_port -add_delay [get_ports rst_n]
puts "after repair_design:"
report_design_area
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "setup violating endpoints: [sta::endpoint_violation_count max]"
report_timing_histogram -num_bins 12

# WORST ENDPOINTS
report_checks -scenes WC -path_delay max -group_path_count 20 -format end -digits 1
report_checks -scenes WC -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 20 -format end -digits 1

# WORST PATHS
report_checks -scenes WC -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1
report_checks -scenes WC -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 3 -fields {fanout slew cap} -digits 1

# RESET PATHS
puts "reset input delay: $reset_input_max ps"
report_checks -scenes WC -path_delay max -from [get_ports rst_n] -group_path_count 10 -format end \
  -digits 1
report_checks -scenes WC -path_delay max -from [get_ports rst_n] -group_path_count 1 \
  -fields {fanout slew cap} -digits 1

# HALF-CYCLE PATHS
# Falling-edge registers leave half a cycle to the logic on each side of them.
set fall_data [all_registers -fall_clock [get_clocks clk] -data_pins]
if { [llength $fall_data] > 0 } {
  set fall_clocks [all_registers -fall_clock [get_clocks clk] -clock_pins]
  puts "falling-edge register data pins: [llength $fall_data]"
  report_checks -scenes WC -path_delay max -to $fall_data -group_path_count 10 -format end -digits 1
  report_checks -scenes WC -path_delay max -from $fall_clocks -group_path_count 10 -format end \
    -digits 1
  report_checks -scenes WC -path_delay max -to $fall_data -group_path_count 1 \
    -fields {fanout slew cap} -digits 1
  report_checks -scenes WC -path_delay max -from $fall_clocks -group_path_count 1 \
    -fields {fanout slew cap} -digits 1
}

if { [sta::endpoint_violation_count max] > 0 } {
  puts "Error: setup violations at the slow corner"
  exit 1
}
