# Entry FIFO of 6, up to 2 writes open, up to 16 entries a job. Bounds in
# clocks once a step is due: opening header on AW 1, entry burst 1, final
# header 7 (after an ABORT the dropped entries leave one a clock), job done 0
# after the final response. Owed W beats, BREADY and taking an entry while
# the FIFO has room have no wait.
[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_PROGRESS lh_trk_pkg.sv lh_fifo.sv lh_trk_wr.sv lh_trk_wr_props_bind.sv lh_axi_slave_formal.sv lh_trk_wr_formal.sv --top lh_trk_wr_formal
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
