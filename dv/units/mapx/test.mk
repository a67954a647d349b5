tb_mapx_SRC := -f rtl/lh_common.f -f rtl/lh_axi_mst.f -f rtl/lh_mapx.f dv/models/lh_axi_mem.sv dv/units/mapx/tb_mapx.sv

TESTS += mapx_m128
mapx_m128_TOP := tb_mapx
mapx_m128_ARGS := +test=m128

TESTS += mapx_m256
mapx_m256_TOP := tb_mapx
mapx_m256_ARGS := +test=m256

TESTS += mapx_m512
mapx_m512_TOP := tb_mapx
mapx_m512_ARGS := +test=m512

TESTS += mapx_headers_only
mapx_headers_only_TOP := tb_mapx
mapx_headers_only_ARGS := +test=headers_only
mapx_headers_only_SEED := 5

TESTS += mapx_errors
mapx_errors_TOP := tb_mapx
mapx_errors_ARGS := +test=errors
mapx_errors_SEED := 11

TESTS += mapx_slow_memory
mapx_slow_memory_TOP := tb_mapx
mapx_slow_memory_ARGS := +test=slow_memory

TESTS += mapx_reset
mapx_reset_TOP := tb_mapx
mapx_reset_ARGS := +test=reset
mapx_reset_SEED := 2

TESTS += mapx_chan_m128
mapx_chan_m128_TOP := tb_mapx
mapx_chan_m128_ARGS := +test=chan_m128

TESTS += mapx_chan_mixed
mapx_chan_mixed_TOP := tb_mapx
mapx_chan_mixed_ARGS := +test=chan_mixed
mapx_chan_mixed_SEED := 7

TESTS += mapx_chan_m512
mapx_chan_m512_TOP := tb_mapx
mapx_chan_m512_ARGS := +test=chan_m512

TESTS += mapx_chan_clamp
mapx_chan_clamp_TOP := tb_mapx
mapx_chan_clamp_ARGS := +test=chan_clamp

TESTS += mapx_chan_errors
mapx_chan_errors_TOP := tb_mapx
mapx_chan_errors_ARGS := +test=chan_errors
mapx_chan_errors_SEED := 13

TESTS += mapx_chan_slow_memory
mapx_chan_slow_memory_TOP := tb_mapx
mapx_chan_slow_memory_ARGS := +test=chan_slow_memory

# Channel map tests with the reorder buffers on the ASAP7 register file models
tb_mapx_macros_SRC := $(tb_mapx_SRC)
tb_mapx_macros_MODULE := tb_mapx
tb_mapx_macros_FLAGS := +define+LH_ASAP7_MACROS

TESTS += mapx_chan_m512_macros
mapx_chan_m512_macros_TOP := tb_mapx_macros
mapx_chan_m512_macros_ARGS := +test=chan_m512

TESTS += mapx_chan_mixed_macros
mapx_chan_mixed_macros_TOP := tb_mapx_macros
mapx_chan_mixed_macros_ARGS := +test=chan_mixed
mapx_chan_mixed_macros_SEED := 23
