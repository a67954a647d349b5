rtl/lh_pkg.sv
rtl/lh_round_pkg.sv
rtl/lh_ram_sp.sv
rtl/lh_ram_tp.sv
rtl/lh_clock_gate.sv
rtl/lh_fifo.sv
rtl/lh_float.sv
