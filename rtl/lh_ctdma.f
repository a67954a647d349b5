rtl/lh_ctdma_pkg.sv
rtl/lh_ctdma_recip.sv
rtl/lh_ctdma_wr.sv
rtl/lh_ctdma_tile.sv
rtl/lh_ctdma_rd.sv
rtl/lh_ctdma_stream.sv
rtl/lh_ctdma.sv
