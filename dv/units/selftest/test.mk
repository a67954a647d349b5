TESTS += common_cells
tb_common_SRC := -f rtl/lh_common.f dv/units/selftest/tb_common.sv
common_cells_TOP := tb_common

# RAM wrapper on the macro models
tb_ram_macros_SRC := -f rtl/lh_common.f dv/units/selftest/tb_ram_macros.sv
tb_ram_macros_FLAGS := +define+LH_ASAP7_MACROS
tb_ram_macros_OPT_FAST := -O0
TESTS += ram_macros
ram_macros_TOP := tb_ram_macros
