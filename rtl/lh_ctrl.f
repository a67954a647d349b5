rtl/lh_ctrl_pkg.sv
rtl/lh_ctrl_regs.sv
rtl/lh_ctrl_ctx.sv
rtl/lh_ctrl_count.sv
rtl/lh_ctrl.sv
