rtl/lh_cfar_core.sv
rtl/lh_cfar_list.sv
rtl/lh_cfar.sv
