# Beamformer alone: every beam against the reference, with long holds so that
# the azimuth stage refills a half while it is read
tb_aoa_beam_SRC := rtl/lh_aoa_pkg.sv rtl/lh_round_pkg.sv rtl/lh_aoa_twiddle_rom.sv rtl/lh_aoa_dot.sv \
  rtl/lh_aoa_beam.sv dv/units/aoa_beam/tb_aoa_beam.sv
tb_aoa_beam_OPT_FAST := -O0

TESTS += aoa_beam_random
aoa_beam_random_TOP := tb_aoa_beam
aoa_beam_random_ARGS := +test=random +seed=31 +gap=30 +stall=20 +hold=2
aoa_beam_random_SEED := 31

TESTS += aoa_beam_abort
aoa_beam_abort_TOP := tb_aoa_beam
aoa_beam_abort_ARGS := +test=abort +seed=33 +gap=20 +stall=20 +hold=2
aoa_beam_abort_SEED := 33

TESTS += aoa_beam_rate
aoa_beam_rate_TOP := tb_aoa_beam
aoa_beam_rate_ARGS := +test=rate +seed=35
