[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_PROGRESS lh_aoa_pkg.sv lh_fifo.sv lh_aoa_fetch.sv lh_aoa_fetch_props_bind.sv lh_axi_slave_formal.sv lh_aoa_fetch_formal.sv --top lh_aoa_fetch_formal
prep -top lh_aoa_fetch_formal
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lh_aoa_fetch_formal

[files]
../../rtl/lh_aoa_pkg.sv
../../rtl/lh_fifo.sv
../../rtl/lh_aoa_fetch.sv
lh_aoa_fetch_props_bind.sv
lh_axi_slave_formal.sv
lh_aoa_fetch_formal.sv
