TESTS += common_cells
tb_common_SRC := -f rtl/lh_common.f dv/units/selftest/tb_common.sv
common_cells_TOP := tb_common
