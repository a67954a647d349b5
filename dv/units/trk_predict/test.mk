tb_trk_predict_SRC := rtl/lh_trk_pkg.sv rtl/lh_ram_sp.sv rtl/lh_trk_mul.sv rtl/lh_trk_recip_rom.sv \
  rtl/lh_trk_predict.sv dv/models/lh_trk_dv_pkg.sv dv/units/trk_predict/tb_trk_predict.sv
tb_trk_predict_FLAGS := -Wno-IMPURE
tb_trk_predict_OPT_FAST := -O0

TESTS += trk_predict_random
trk_predict_random_TOP := tb_trk_predict
trk_predict_random_ARGS := +test=random
trk_predict_random_SEED := 3

TESTS += trk_predict_saturation
trk_predict_saturation_TOP := tb_trk_predict
trk_predict_saturation_ARGS := +test=saturation
trk_predict_saturation_SEED := 5

TESTS += trk_predict_determinant
trk_predict_determinant_TOP := tb_trk_predict
trk_predict_determinant_ARGS := +test=determinant
trk_predict_determinant_SEED := 7

TESTS += trk_predict_rounding
trk_predict_rounding_TOP := tb_trk_predict
trk_predict_rounding_ARGS := +test=rounding
trk_predict_rounding_SEED := 19

TESTS += trk_predict_recip
trk_predict_recip_TOP := tb_trk_predict
trk_predict_recip_ARGS := +test=recip
trk_predict_recip_SEED := 11

TESTS += trk_predict_table
trk_predict_table_TOP := tb_trk_predict
trk_predict_table_ARGS := +test=table
trk_predict_table_SEED := 23

TESTS += trk_predict_fresh
trk_predict_fresh_TOP := tb_trk_predict
trk_predict_fresh_ARGS := +test=fresh

TESTS += trk_predict_abort
trk_predict_abort_TOP := tb_trk_predict
trk_predict_abort_ARGS := +test=abort
trk_predict_abort_SEED := 13

TESTS += trk_predict_reset
trk_predict_reset_TOP := tb_trk_predict
trk_predict_reset_ARGS := +test=reset
trk_predict_reset_SEED := 17

TESTS += trk_predict_rate
trk_predict_rate_TOP := tb_trk_predict
trk_predict_rate_ARGS := +test=rate
