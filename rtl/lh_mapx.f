rtl/lh_mapx_cell.sv
rtl/lh_mapx.sv
