[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS lh_pkg.sv lh_ctrl_pkg.sv lh_ctrl_regs.sv lh_ctrl_ctx.sv lh_ctrl_count.sv lh_ctrl.sv lh_ctrl_formal.sv --top lh_ctrl_formal
prep -top lh_ctrl_formal

[files]
../../rtl/lh_pkg.sv
../../rtl/lh_ctrl_pkg.sv
../../rtl/lh_ctrl_regs.sv
../../rtl/lh_ctrl_ctx.sv
../../rtl/lh_ctrl_count.sv
../../rtl/lh_ctrl.sv
lh_ctrl_formal.sv
