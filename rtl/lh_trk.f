rtl/lh_trk_pkg.sv
rtl/lh_ram_sp.sv
rtl/lh_clock_gate.sv
rtl/lh_fifo.sv
rtl/lh_trk_ctrl.sv
rtl/lh_trk_fetch.sv
rtl/lh_trk_mul.sv
rtl/lh_trk_recip_rom.sv
rtl/lh_trk_predict.sv
rtl/lh_trk_gate.sv
rtl/lh_trk_assoc.sv
rtl/lh_trk_birth.sv
rtl/lh_trk_kalman.sv
rtl/lh_trk_update.sv
rtl/lh_trk_wr.sv
rtl/lh_trk.sv
