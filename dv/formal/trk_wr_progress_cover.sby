# Same FIFO, write and entry limits as the proof
[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_REACH lh_trk_pkg.sv lh_fifo.sv lh_trk_wr.sv lh_trk_wr_props_bind.sv lh_axi_slave_formal.sv lh_trk_wr_formal.sv --top lh_trk_wr_formal
prep -top lh_trk_wr_formal
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lh_trk_wr_formal

[files]
../../rtl/lh_trk_pkg.sv
../../rtl/lh_fifo.sv
../../rtl/lh_trk_wr.sv
lh_trk_wr_props_bind.sv
lh_axi_slave_formal.sv
lh_trk_wr_formal.sv
