tb_cfar_list_SRC := -f rtl/lh_common.f -f rtl/lh_axi_mst.f rtl/lh_cfar_list.sv \
  dv/models/lh_axi_mem.sv dv/units/cfar_list/tb_cfar_list.sv
tb_cfar_list_OPT_FAST := -O0

TESTS += cfar_list_basic
cfar_list_basic_TOP := tb_cfar_list
cfar_list_basic_ARGS := +test=basic

TESTS += cfar_list_caps
cfar_list_caps_TOP := tb_cfar_list
cfar_list_caps_ARGS := +test=caps
cfar_list_caps_SEED := 3

TESTS += cfar_list_float
cfar_list_float_TOP := tb_cfar_list
cfar_list_float_ARGS := +test=float
cfar_list_float_SEED := 7

TESTS += cfar_list_errors
cfar_list_errors_TOP := tb_cfar_list
cfar_list_errors_ARGS := +test=errors
cfar_list_errors_SEED := 11

TESTS += cfar_list_backpressure
cfar_list_backpressure_TOP := tb_cfar_list
cfar_list_backpressure_ARGS := +test=backpressure
cfar_list_backpressure_SEED := 5

TESTS += cfar_list_headers_only
cfar_list_headers_only_TOP := tb_cfar_list
cfar_list_headers_only_ARGS := +test=headers_only
cfar_list_headers_only_SEED := 13

TESTS += cfar_list_reset
cfar_list_reset_TOP := tb_cfar_list
cfar_list_reset_ARGS := +test=reset
cfar_list_reset_SEED := 2

tb_cfar_unit_SRC := -f rtl/lh_common.f -f rtl/lh_axi_mst.f -f rtl/lh_cfar.f \
  dv/models/lh_axi_mem.sv dv/units/cfar_list/tb_cfar_unit.sv

TESTS += cfar_list_unit_gating
cfar_list_unit_gating_TOP := tb_cfar_unit
cfar_list_unit_gating_ARGS := +test=m128

TESTS += cfar_list_unit_slow_feed
cfar_list_unit_slow_feed_TOP := tb_cfar_unit
cfar_list_unit_slow_feed_ARGS := +test=m256
cfar_list_unit_slow_feed_SEED := 4

TESTS += cfar_list_unit_forced
cfar_list_unit_forced_TOP := tb_cfar_unit
cfar_list_unit_forced_ARGS := +test=forced
cfar_list_unit_forced_SEED := 6

TESTS += cfar_list_unit_test_en
cfar_list_unit_test_en_TOP := tb_cfar_unit
cfar_list_unit_test_en_ARGS := +test=test_en
cfar_list_unit_test_en_SEED := 8
