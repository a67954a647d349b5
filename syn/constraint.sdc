# Lhotse-ISAC block constraints, ASAP7 units (ps)

current_design $::env(DESIGN_NAME)

set clk_period 3255.0
set io_max [expr {0.2 * $clk_period}]
set io_min 20.0

create_clock -name clk -period $clk_period [get_ports i_clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

