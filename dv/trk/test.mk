include dv/trk/model.mk

# Top-level tests against the model. The build is at -O1, which costs about
# a minute more than -O0 and runs the scene and the long TR1 runs three to
# five times faster.
tb_trk_OPT_FAST := -O1
tb_trk_FLAGS := -Wno-IMPURE
tb_trk_SRC := -f rtl/lh_trk.f rtl/lh_pkg.sv dv/models/lh_trk_dv_pkg.sv dv/models/lh_axi_mem.sv \
  dv/models/lh_apb_host.sv -Idv/trk dv/trk/tb_trk.sv dv/cover/lh_trk_cover.sv \
  dv/formal/lh_trk_fetch_props_bind.sv dv/formal/lh_trk_wr_props_bind.sv \
  dv/formal/lh_trk_ctrl_props_bind.sv dv/formal/lh_trk_assoc_props_bind.sv \
  dv/formal/lh_trk_update_props_bind.sv

TRK_TESTS := trk_scene trk_full_table trk_list1024 trk_errors trk_input_flags trk_stale trk_order trk_abort \
  trk_clear trk_reset trk_regs trk_tr1_slow trk_tr2_span trk_tr3_id_wrap trk_tr4_clutter trk_tr5_gap \
  trk_sat_limits trk_simul_irq trk_simul_start trk_simul_abort trk_test_en trk_reset_apb \
  trk_error_beats trk_order_gap trk_busy_reads trk_simul_clear \
  trk_simul_idle trk_simul_abort_phases trk_simul_w1c trk_simul_counts \
  trk_sat_partial trk_ctrl_abort trk_flag_mix trk_reg_limits
TESTS += $(TRK_TESTS)
$(foreach t,$(TRK_TESTS),$(eval $(t)_TOP := tb_trk)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 600))

# Slow, stalling memory for the scene and the throughput case
trk_scene_SEED := 31
trk_scene_ARGS += +watchdog=12000000 +axi_mem_lat_min=5 +axi_mem_lat_max=60 +axi_mem_aw_ready=60 \
  +axi_mem_w_ready=70 +axi_mem_ar_ready=60 +axi_mem_b_valid=80 +axi_mem_r_valid=80
trk_list1024_SEED := 33
trk_list1024_ARGS += +axi_mem_lat_min=20 +axi_mem_lat_max=180 +axi_mem_ar_ready=70 +axi_mem_r_valid=80 \
  +axi_mem_aw_ready=70 +axi_mem_w_ready=70 +axi_mem_b_valid=80

# Fast memory for the long runs of few targets
trk_tr1_slow_ARGS += +watchdog=20000000 +axi_mem_lat_min=1 +axi_mem_lat_max=6 +axi_mem_ar_ready=100 \
  +axi_mem_aw_ready=100 +axi_mem_w_ready=100
trk_abort_SEED := 35
trk_reset_SEED := 37
