rtl/lh_doppler_twiddle_pkg.sv
rtl/lh_doppler_delay.sv
rtl/lh_doppler_bf.sv
rtl/lh_doppler_twmul.sv
rtl/lh_doppler_fft.sv
rtl/lh_doppler_acc.sv
rtl/lh_doppler.sv
