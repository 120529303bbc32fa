current_design hrt_pmc

# CLOCK
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# SYNCHRONOUS PORTS
# The cores, regulators and sensor bus launch and capture on the same uncore
# clock, so each side gets 30 percent of the period and at least 20 ps of hold.
set sync_inputs [list]
foreach name {apb_req_i core_req_i vr_i therm_i} {
  set sync_inputs [concat $sync_inputs [get_ports ${name}*]]
}
set_input_delay -max [expr $clk_period * 0.3] -clock clk $sync_inputs
set_input_delay -min 20 -clock clk $sync_inputs
set_output_delay -max [expr $clk_period * 0.3] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# ASYNCHRONOUS PORTS
# The emergency input enters through the two-flop synchronizer and the reset
# through the reset synchronizer, so neither has a timed path to the first flop.
set_input_delay -max 0 -clock clk [get_ports {emergency_i rst_ni}]
set_input_delay -min 0 -clock clk [get_ports {emergency_i rst_ni}]
set_false_path -from [get_ports {emergency_i rst_ni}]

set_load 2 [all_outputs]
