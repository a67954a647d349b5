tb_aoa_dsp_SRC := rtl/lh_aoa_pkg.sv rtl/lh_round_pkg.sv rtl/lh_ram_sp.sv rtl/lh_float.sv rtl/lh_aoa_twiddle_rom.sv \
  rtl/lh_aoa_recip_rom.sv rtl/lh_aoa_dot.sv rtl/lh_aoa_snap.sv rtl/lh_aoa_beam.sv rtl/lh_aoa_peak.sv \
  dv/units/aoa_dsp/tb_aoa_dsp.sv
# The reference loops would otherwise be unrolled into tens of megabytes of C++
tb_aoa_dsp_FLAGS := --unroll-count 1
tb_aoa_dsp_OPT_FAST := -O0

TESTS += aoa_dsp_random
aoa_dsp_random_TOP := tb_aoa_dsp
aoa_dsp_random_ARGS := +test=random +seed=3
aoa_dsp_random_SEED := 3

TESTS += aoa_dsp_random_stall
aoa_dsp_random_stall_TOP := tb_aoa_dsp
aoa_dsp_random_stall_ARGS := +test=random +seed=17 +stall=40 +gap=50
aoa_dsp_random_stall_SEED := 17

TESTS += aoa_dsp_targets
aoa_dsp_targets_TOP := tb_aoa_dsp
aoa_dsp_targets_ARGS := +test=targets +seed=5

TESTS += aoa_dsp_grid
aoa_dsp_grid_TOP := tb_aoa_dsp
aoa_dsp_grid_ARGS := +test=grid +seed=7

TESTS += aoa_dsp_alias
aoa_dsp_alias_TOP := tb_aoa_dsp
aoa_dsp_alias_ARGS := +test=alias +seed=9 +stall=20

TESTS += aoa_dsp_edge
aoa_dsp_edge_TOP := tb_aoa_dsp
aoa_dsp_edge_ARGS := +test=edge +seed=11

TESTS += aoa_dsp_ties
aoa_dsp_ties_TOP := tb_aoa_dsp
aoa_dsp_ties_ARGS := +test=ties +seed=13

TESTS += aoa_dsp_flat
aoa_dsp_flat_TOP := tb_aoa_dsp
aoa_dsp_flat_ARGS := +test=flat +seed=15

TESTS += aoa_dsp_single_row
aoa_dsp_single_row_TOP := tb_aoa_dsp
aoa_dsp_single_row_ARGS := +test=single_row +seed=19

TESTS += aoa_dsp_failed
aoa_dsp_failed_TOP := tb_aoa_dsp
aoa_dsp_failed_ARGS := +test=failed +seed=21 +stall=30

TESTS += aoa_dsp_exponents
aoa_dsp_exponents_TOP := tb_aoa_dsp
aoa_dsp_exponents_ARGS := +test=exponents +seed=23

TESTS += aoa_dsp_cal
aoa_dsp_cal_TOP := tb_aoa_dsp
aoa_dsp_cal_ARGS := +test=cal +seed=25 +stall=30

TESTS += aoa_dsp_abort
aoa_dsp_abort_TOP := tb_aoa_dsp
aoa_dsp_abort_ARGS := +test=abort +seed=27 +stall=30
aoa_dsp_abort_SEED := 27

TESTS += aoa_dsp_rate
aoa_dsp_rate_TOP := tb_aoa_dsp
aoa_dsp_rate_ARGS := +test=rate +seed=29

TESTS += aoa_dsp_subnormal
aoa_dsp_subnormal_TOP := tb_aoa_dsp
aoa_dsp_subnormal_ARGS := +test=subnormal +seed=31
