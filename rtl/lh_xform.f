rtl/lh_fft_twiddle_rom.sv
rtl/lh_fft_twiddle.sv
rtl/lh_fft_spatial.sv
rtl/lh_fft_rotator.sv
rtl/lh_fft_delay.sv
rtl/lh_fft_sdf_stage.sv
rtl/lh_fft_core.sv
rtl/lh_xform_sched.sv
rtl/lh_xform.sv
