# lh_refdiv_lane: a logical shift in round_shift gives the same outputs as the arithmetic one

[gold]
read_slang -DSYNTHESIS gold/lh_pkg.sv gold/lh_refdiv_recip_rom.sv gold/lh_refdiv_lane.sv --top lh_refdiv_lane
prep -top lh_refdiv_lane
# The reciprocal ROM becomes a memory, which the sat strategy skips
memory_map

[gate]
read_slang -DSYNTHESIS rtl/lh_pkg.sv rtl/lh_refdiv_recip_rom.sv rtl/lh_refdiv_lane.sv --top lh_refdiv_lane
prep -top lh_refdiv_lane
memory_map

# Keep len11_r inside the output partition. As a free cut point it could
# exceed 44, the width of the products, and then the sign bit would reach
# o_mant.
[match lh_refdiv_lane]
gold-nomatch len11_r

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
