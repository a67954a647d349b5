tb_doppler_SRC := -f rtl/lh_common.f -f rtl/lh_doppler.f dv/units/doppler/tb_doppler.sv

TESTS += doppler_tones doppler_flen doppler_window doppler_random doppler_backpressure doppler_float doppler_load doppler_load512 doppler_reset

doppler_tones_TOP := tb_doppler
doppler_tones_ARGS := +test=tones +seed=11
doppler_flen_TOP := tb_doppler
doppler_flen_ARGS := +test=flen +seed=12
doppler_window_TOP := tb_doppler
doppler_window_ARGS := +test=window +seed=13
doppler_random_TOP := tb_doppler
doppler_random_ARGS := +test=random +seed=14
doppler_backpressure_TOP := tb_doppler
doppler_backpressure_ARGS := +test=backpressure +seed=19
doppler_float_TOP := tb_doppler
doppler_float_ARGS := +test=float +seed=15
doppler_load_TOP := tb_doppler
doppler_load_ARGS := +test=load +seed=16 +flen=0
doppler_load512_TOP := tb_doppler
doppler_load512_ARGS := +test=load +seed=18 +flen=2
doppler_reset_TOP := tb_doppler
doppler_reset_ARGS := +test=reset +seed=17

TESTS += doppler_chan
doppler_chan_TOP := tb_doppler
doppler_chan_ARGS := +test=chan +seed=21
