[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_REACH lh_trk_pkg.sv lh_fifo.sv lh_trk_ctrl.sv lh_trk_ctrl_props_bind.sv lh_trk_ctrl_formal.sv --top lh_trk_ctrl_formal
prep -top lh_trk_ctrl_formal
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lh_trk_ctrl_formal

[files]
../../rtl/lh_trk_pkg.sv
../../rtl/lh_fifo.sv
../../rtl/lh_trk_ctrl.sv
lh_trk_ctrl_props_bind.sv
lh_trk_ctrl_formal.sv
