# Same list and read limits as the proof
[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_REACH lh_trk_pkg.sv lh_ram_sp.sv lh_trk_fetch.sv lh_trk_fetch_props_bind.sv lh_axi_slave_formal.sv lh_trk_fetch_formal.sv --top lh_trk_fetch_formal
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
