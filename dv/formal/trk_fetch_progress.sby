# List of up to 31 entries, up to 8 reads open. Bounds in clocks once a step
# is due: header read on AR 1, the step after the header (entry read, second
# header read or done) 4, next entry read 1, second header read 3 after the
# last entry beat, done 4 after the last response. RREADY has no wait.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_PROGRESS lh_trk_pkg.sv lh_ram_sp.sv lh_trk_fetch.sv lh_trk_fetch_props_bind.sv lh_axi_slave_formal.sv lh_trk_fetch_formal.sv --top lh_trk_fetch_formal
prep -top lh_trk_fetch_formal
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lh_trk_fetch_formal

[files]
../../rtl/lh_trk_pkg.sv
../../rtl/lh_ram_sp.sv
../../rtl/lh_trk_fetch.sv
lh_trk_fetch_props_bind.sv
lh_axi_slave_formal.sv
lh_trk_fetch_formal.sv
