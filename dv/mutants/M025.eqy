# lh_fft_spatial: a logical shift in half_sum gives the same outputs as the arithmetic one

[gold]
read_slang -DSYNTHESIS gold/lh_pkg.sv gold/lh_fft_spatial.sv --top lh_fft_spatial
prep -top lh_fft_spatial

[gate]
read_slang -DSYNTHESIS rtl/lh_pkg.sv rtl/lh_fft_spatial.sv --top lh_fft_spatial
prep -top lh_fft_spatial

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
