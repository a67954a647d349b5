# Full table of 64 slots. No birth comes before the first walk over the 64
# slots has ended, so the first 66 steps are not searched.
[options]
mode cover
depth 73
skip 66

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_REACH -DCHECK_REACH_COMMIT lh_trk_pkg.sv lh_ram_sp.sv lh_fifo.sv lh_trk_mul.sv lh_trk_birth.sv lh_trk_kalman.sv lh_trk_update.sv lh_trk_update_props_bind.sv lh_trk_update_formal.sv --blackboxed-module lh_ram_sp --blackboxed-module lh_trk_birth --blackboxed-module lh_trk_kalman --top lh_trk_update_formal
prep -top lh_trk_update_formal
# The table RAM, the birth unit and the Kalman filter are cut, so their
# outputs are free
cutpoint -blackbox
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lh_trk_update_formal

[files]
../../rtl/lh_trk_pkg.sv
../../rtl/lh_ram_sp.sv
../../rtl/lh_fifo.sv
../../rtl/lh_trk_mul.sv
../../rtl/lh_trk_birth.sv
../../rtl/lh_trk_kalman.sv
../../rtl/lh_trk_update.sv
lh_trk_update_props_bind.sv
lh_trk_update_formal.sv
