# Lhotse-ISAC block and unit constraints, ASAP7 units (ps)

current_design $::env(DESIGN_NAME)

set clk_period 3255.0
set io_max [expr {0.2 * $clk_period}]
set io_min 20.0

create_clock -name clk -period $clk_period [get_ports i_clk]

# Port delays are taken from the clock as it arrives at one of our registers,
# not at i_clk, because the flops on the other side of a port hang on the
# same clock tree. Taken from i_clk, every input would see the whole insertion
# delay after clock tree synthesis (about 160 ps at the slow corner) as a hold
# violation. Before clock tree synthesis the two are the same.
set reference [lindex [all_registers -clock_pins] 0]
set reference_option {}
if {$reference ne ""} {
  set reference_option [list -reference_pin $reference]
}

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk {*}$reference_option $data_inputs
set_input_delay -min $io_min -clock clk {*}$reference_option $data_inputs
# A cut instance on a gated clock takes that clock through a port of its own
# (syn/split.tcl), which carries a clock and no data.
set data_outputs {}
foreach port [all_outputs] {
  if {![string match *__i_clk [get_full_name $port]]} {
    lappend data_outputs $port
  }
}
set_output_delay -max $io_max -clock clk {*}$reference_option $data_outputs
set_output_delay -min $io_min -clock clk {*}$reference_option $data_outputs
