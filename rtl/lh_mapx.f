rtl/lh_mapx.sv
