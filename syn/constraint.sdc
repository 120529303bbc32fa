set design $::env(DESIGN_NAME)

# CLOCK
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT CLASSES
set async_names {emergency_i rst_ni}
set sync_inputs [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if { $name ne "clk_i" && [lsearch -exact $async_names $name] < 0 } {
    lappend sync_inputs $port
  }
}

# SYNCHRONOUS PORTS
# Full design: the cores, regulators and sensor bus launch and capture on the
# same uncore clock, so each side of a chip port gets 30 percent of the period
# and holds at least 20 ps. An input may change 20 ps after the edge, and an
# output must hold for 20 ps, which is a minimum output delay of -20.
#
# A unit run: every unit port ends on another unit or on a chip port through
# the top-level wiring. Each such path is split at 40 percent of the period.
# The sending side (a flop and the top-level route, or the chip's 30 percent
# and the route in from the pad) must arrive by then, and the receiving side
# keeps the other 60 percent. Hold is split at 20 ps the same way: an input may
# change 20 ps after the edge, so an output must hold for 20 ps.
if { $design eq "hrt_pmc" } {
  set input_max  [expr $clk_period * 0.3]
  set input_min  20
  set output_max [expr $clk_period * 0.3]
  set output_min -20
} else {
  set input_max  [expr $clk_period * 0.4]
  set input_min  20
  set output_max [expr $clk_period * 0.6]
  set output_min -20
}
#
# In a unit run the neighbouring flop hangs on the same balanced clock tree as
# the unit's own flops, so the unit budgets are taken from the clock pin of one
# of its flops. Without that, the unit's clock insertion delay would count as
# a hold violation at every input.
set reference [list]
if { $design ne "hrt_pmc" } {
  set clock_pins [all_registers -clock_pins]
  if { [llength $clock_pins] > 0 } {
    set reference [list -reference_pin [lindex $clock_pins 0]]
  }
}
set_input_delay -max $input_max -clock clk {*}$reference $sync_inputs
set_input_delay -min $input_min -clock clk {*}$reference $sync_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]

# ASYNCHRONOUS PORTS
# The emergency input enters through the two-flop synchronizer and has no timed
# path to the first flop. The chip reset asserts asynchronously and needs no
# timing on its way into the reset synchronizer. In a unit run rst_ni stands
# for the synchronizer output. Its release to the reset flops (recovery and
# removal) is timed by no run of this flow, because the reset tree is built
# only by the integrator, and the implementation notes give its budget.
set async_ports [get_ports -quiet $async_names]
if { [llength $async_ports] > 0 } {
  set_input_delay -max 0 -clock clk $async_ports
  set_input_delay -min 0 -clock clk $async_ports
  set_false_path -from $async_ports
}

set_load 2 [all_outputs]
