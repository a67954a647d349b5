[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS lh_pkg.sv lh_ctrl_ctx.sv lh_ctrl_ctx_formal.sv -G CFAR_EN=0 --top lh_ctrl_ctx_formal
prep -top lh_ctrl_ctx_formal

[files]
../../rtl/lh_pkg.sv
../../rtl/lh_ctrl_ctx.sv
lh_ctrl_ctx_formal.sv
