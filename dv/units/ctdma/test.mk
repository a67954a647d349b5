tb_ctdma_SRC := -f rtl/lh_common.f -f rtl/lh_ctdma.f dv/formal/lh_ctdma_props_bind.sv dv/models/lh_axi_mem.sv dv/units/ctdma/tb_ctdma.sv

CTDMA_TESTS := ctdma_basic ctdma_random ctdma_drops ctdma_abort ctdma_clutter ctdma_wr_error \
  ctdma_rd_error ctdma_flen ctdma_backpressure ctdma_reset ctdma_random_errors
TESTS += $(CTDMA_TESTS)
$(foreach t,$(CTDMA_TESTS),$(eval $(t)_TOP := tb_ctdma))
$(foreach t,$(CTDMA_TESTS),$(eval $(t)_TIMEOUT := 300))

ctdma_basic_ARGS := +scenario=basic
ctdma_random_ARGS := +scenario=random
ctdma_random_SEED := 7
ctdma_drops_ARGS := +scenario=drops
ctdma_abort_ARGS := +scenario=abort
ctdma_clutter_ARGS := +scenario=clutter
ctdma_wr_error_ARGS := +scenario=wr_error
ctdma_rd_error_ARGS := +scenario=rd_error
ctdma_flen_ARGS := +scenario=flen
ctdma_backpressure_ARGS := +scenario=random +ready_pct=35 +grant_pct=30 +axi_mem_w_ready=40 \
  +axi_mem_r_valid=50 +axi_mem_lat_max=200
ctdma_backpressure_SEED := 11
ctdma_reset_ARGS := +scenario=reset
ctdma_random_errors_ARGS := +scenario=random_errors +axi_mem_rd_err=1
ctdma_random_errors_SEED := 5

# Every entry of the clutter-mean reciprocal table
tb_ctdma_recip_SRC := -f rtl/lh_common.f rtl/lh_ctdma_pkg.sv rtl/lh_ctdma_recip.sv dv/units/ctdma/tb_ctdma_recip.sv
TESTS += ctdma_recip
ctdma_recip_TOP := tb_ctdma_recip
