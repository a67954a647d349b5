# lh_ctdma_wr: running the exponent loop past NUM_CH - 1 leaves every output unchanged

[gold]
read_slang -DSYNTHESIS gold/lh_pkg.sv gold/lh_ctdma_pkg.sv gold/lh_ctdma_wr.sv --top lh_ctdma_wr
prep -top lh_ctdma_wr

[gate]
read_slang -DSYNTHESIS rtl/lh_pkg.sv rtl/lh_ctdma_pkg.sv rtl/lh_ctdma_wr.sv --top lh_ctdma_wr
prep -top lh_ctdma_wr

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
