# Result writer: burst cuts, the two header writes, error responses and abort
tb_aoa_wr_SRC := rtl/lh_aoa_pkg.sv rtl/lh_fifo.sv rtl/lh_aoa_wr.sv dv/formal/lh_aoa_wr_props_bind.sv \
  dv/units/aoa_wr/tb_aoa_wr.sv
tb_aoa_wr_OPT_FAST := -O0

TESTS += aoa_wr_bursts aoa_wr_errors aoa_wr_abort
aoa_wr_bursts_TOP := tb_aoa_wr
aoa_wr_bursts_ARGS := +test=bursts
aoa_wr_errors_TOP := tb_aoa_wr
aoa_wr_errors_ARGS := +test=errors
aoa_wr_abort_TOP := tb_aoa_wr
aoa_wr_abort_ARGS := +test=abort
