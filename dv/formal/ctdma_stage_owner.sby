[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS lh_pkg.sv lh_fifo.sv lh_ctdma_pkg.sv lh_ctdma_wr.sv lh_ctdma_tile.sv lh_ctdma_stage_formal.sv --top lh_ctdma_stage_formal
prep -top lh_ctdma_stage_formal

[files]
../../rtl/lh_pkg.sv
../../rtl/lh_fifo.sv
../../rtl/lh_ctdma_pkg.sv
../../rtl/lh_ctdma_wr.sv
../../rtl/lh_ctdma_tile.sv
lh_ctdma_stage_formal.sv
