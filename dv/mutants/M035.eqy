# lh_cfar_rank: starting the compare loop at i - 1 only adds compares on and
# below the diagonal, which the rank count never reads. The split and purge
# drop those unread flop bits, and the compare nets themselves are left
# unmatched because they differ below the diagonal.

[gold]
read_slang -DSYNTHESIS gold/lh_cfar_rank.sv --top lh_cfar_rank
prep -top lh_cfar_rank
splitcells
opt_clean -purge

[gate]
read_slang -DSYNTHESIS rtl/lh_cfar_rank.sv --top lh_cfar_rank
prep -top lh_cfar_rank
splitcells
opt_clean -purge

[match lh_cfar_rank]
gold-nomatch first
gate-nomatch first

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
