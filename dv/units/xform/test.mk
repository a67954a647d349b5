# Shared engine, the engine alone against a DFT and the scheduler scenarios
tb_fft_core_SRC := -f rtl/lh_common.f -f rtl/lh_xform.f dv/units/xform/tb_fft_core.sv
TESTS += xform_engine
xform_engine_TOP := tb_fft_core
xform_engine_ARGS := +blocks=40
xform_engine_SEED := 3
xform_engine_TIMEOUT := 300

# The same engine test with the delay lines on the ASAP7 macro models
tb_fft_core_macros_SRC := $(tb_fft_core_SRC)
tb_fft_core_macros_MODULE := tb_fft_core
tb_fft_core_macros_FLAGS := +define+LH_ASAP7_MACROS
TESTS += xform_engine_macros
xform_engine_macros_TOP := tb_fft_core_macros
xform_engine_macros_ARGS := +blocks=40
xform_engine_macros_SEED := 19
xform_engine_macros_TIMEOUT := 300

tb_xform_SRC := -f rtl/lh_common.f -f rtl/lh_xform.f dv/units/xform/tb_xform.sv
TESTS += xform_sched xform_drop xform_abort xform_reset xform_load
xform_sched_TOP := tb_xform
xform_sched_ARGS := +scenario=basic
xform_sched_SEED := 5
xform_sched_TIMEOUT := 300
xform_drop_TOP := tb_xform
xform_drop_ARGS := +scenario=drop
xform_drop_SEED := 7
xform_drop_TIMEOUT := 300
xform_abort_TOP := tb_xform
xform_abort_ARGS := +scenario=abort
xform_abort_SEED := 11
xform_abort_TIMEOUT := 300
xform_reset_TOP := tb_xform
xform_reset_ARGS := +scenario=reset
xform_reset_SEED := 17
xform_reset_TIMEOUT := 300
xform_load_TOP := tb_xform
xform_load_ARGS := +scenario=load
xform_load_SEED := 13
xform_load_TIMEOUT := 300
