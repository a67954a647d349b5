# Two tracks and two measurements. No job assigns a track within 24 cycles
# of reset, so those steps are not searched.
[options]
mode cover
depth 56
skip 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCHECK_REACH lh_trk_pkg.sv lh_ram_sp.sv lh_trk_gate.sv lh_trk_assoc.sv lh_trk_assoc_props_bind.sv lh_trk_assoc_formal.sv --top lh_trk_assoc_formal
prep -top lh_trk_assoc_formal
# The d^2 of every pair is left free ahead of the gate's clamps and threshold
cutpoint w:*.u_gate.dist_r w:*.u_gate.dist_ok_r w:*.u_gate.dist_wrapped_r
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lh_trk_assoc_formal

[files]
../../rtl/lh_trk_pkg.sv
../../rtl/lh_ram_sp.sv
../../rtl/lh_trk_gate.sv
../../rtl/lh_trk_assoc.sv
lh_trk_assoc_props_bind.sv
lh_trk_assoc_formal.sv
