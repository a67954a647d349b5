# lh_ctrl_count: the extra pass of the event loop, past the last counter, changes no output

[gold]
read_slang -DSYNTHESIS gold/lh_pkg.sv gold/lh_ctrl_pkg.sv gold/lh_ctrl_count.sv --top lh_ctrl_count
prep -top lh_ctrl_count

[gate]
read_slang -DSYNTHESIS rtl/lh_pkg.sv rtl/lh_ctrl_pkg.sv rtl/lh_ctrl_count.sv --top lh_ctrl_count
prep -top lh_ctrl_count

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
