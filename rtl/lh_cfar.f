rtl/lh_cfar_fix.sv
rtl/lh_cfar_rank.sv
rtl/lh_cfar_thresh.sv
rtl/lh_cfar_core.sv
rtl/lh_cfar_list.sv
rtl/lh_cfar.sv
