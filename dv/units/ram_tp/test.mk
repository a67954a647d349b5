# Two-port RAM wrapper, behavioural and on the register file models
tb_ram_tp_SRC := -f rtl/lh_common.f dv/units/ram_tp/tb_ram_tp.sv
TESTS += ram_tp
ram_tp_TOP := tb_ram_tp

tb_ram_tp_macros_SRC := $(tb_ram_tp_SRC)
tb_ram_tp_macros_MODULE := tb_ram_tp
tb_ram_tp_macros_FLAGS := +define+LH_ASAP7_MACROS
tb_ram_tp_macros_OPT_FAST := -O0
TESTS += ram_tp_macros
ram_tp_macros_TOP := tb_ram_tp_macros
