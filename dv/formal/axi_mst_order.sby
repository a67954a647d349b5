[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_ORDER lh_pkg.sv lh_fifo.sv lh_axi_mst_skid.sv lh_axi_mst.sv lh_axi_slave_formal.sv lh_axi_mst_formal.sv --top lh_axi_mst_formal
prep -top lh_axi_mst_formal

[files]
../../rtl/lh_pkg.sv
../../rtl/lh_fifo.sv
../../rtl/lh_axi_mst_skid.sv
../../rtl/lh_axi_mst.sv
lh_axi_slave_formal.sv
lh_axi_mst_formal.sv
