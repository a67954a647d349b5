tb_axi_mst_SRC := -f rtl/lh_common.f -f rtl/lh_axi_mst.f dv/models/lh_axi_mem.sv dv/formal/lh_axi_mst_props_bind.sv \
  dv/units/axi_mst/tb_axi_mst.sv
tb_axi_mst_OPT_FAST := -O0

TESTS += axi_mst_directed
axi_mst_directed_TOP := tb_axi_mst
axi_mst_directed_ARGS := +test=directed

TESTS += axi_mst_random
axi_mst_random_TOP := tb_axi_mst
axi_mst_random_ARGS := +test=random

TESTS += axi_mst_random_seed7
axi_mst_random_seed7_TOP := tb_axi_mst
axi_mst_random_seed7_ARGS := +test=random
axi_mst_random_seed7_SEED := 7

TESTS += axi_mst_errors
axi_mst_errors_TOP := tb_axi_mst
axi_mst_errors_ARGS := +test=errors

TESTS += axi_mst_reset
axi_mst_reset_TOP := tb_axi_mst
axi_mst_reset_ARGS := +test=reset
axi_mst_reset_SEED := 3

TESTS += axi_mst_throughput
axi_mst_throughput_TOP := tb_axi_mst
axi_mst_throughput_ARGS := +test=throughput

TESTS += axi_mst_throughput_random
axi_mst_throughput_random_TOP := tb_axi_mst
axi_mst_throughput_random_ARGS := +test=throughput_random

TESTS += axi_mst_aw_slow
axi_mst_aw_slow_TOP := tb_axi_mst
axi_mst_aw_slow_ARGS := +test=aw_slow

tb_axi_mem_SRC := dv/models/lh_axi_mem.sv dv/units/axi_mst/tb_axi_mem.sv

TESTS += axi_mem_model
axi_mem_model_TOP := tb_axi_mem
