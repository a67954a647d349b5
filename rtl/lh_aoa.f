rtl/lh_aoa_pkg.sv
rtl/lh_round_pkg.sv
rtl/lh_ram_sp.sv
rtl/lh_clock_gate.sv
rtl/lh_fifo.sv
rtl/lh_float.sv
rtl/lh_aoa_ctrl.sv
rtl/lh_aoa_fetch.sv
rtl/lh_aoa_twiddle_rom.sv
rtl/lh_aoa_recip_rom.sv
rtl/lh_aoa_dot.sv
rtl/lh_aoa_snap.sv
rtl/lh_aoa_beam.sv
rtl/lh_aoa_peak.sv
rtl/lh_aoa_wr.sv
rtl/lh_aoa.sv
