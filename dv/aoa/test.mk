# Estimator model against the scene and the NumPy beamscan
tb_aoa_model_SRC := -Idv/aoa dv/models/lh_aoa_dv_pkg.sv dv/aoa/tb_aoa_model.sv

TESTS += aoa_model
aoa_model_TOP := tb_aoa_model
aoa_model_ARGS := +name=aoa_model
aoa_model_POST := $(PYTHON) dv/scripts/check_aoa.py $(BUILD)/results/aoa_model_cells.txt
aoa_model_TIMEOUT := 300

# Top-level tests against the model
tb_aoa_OPT_FAST := -O0
tb_aoa_SRC := -f rtl/lh_aoa.f rtl/lh_pkg.sv dv/models/lh_aoa_dv_pkg.sv dv/models/lh_axi_mem.sv \
  dv/models/lh_apb_host.sv -Idv/aoa dv/aoa/tb_aoa.sv
tb_aoa_SRC += dv/formal/lh_aoa_ctrl_props_bind.sv dv/formal/lh_aoa_fetch_props_bind.sv \
  dv/formal/lh_aoa_wr_props_bind.sv
tb_aoa_SRC += dv/cover/lh_aoa_cover.sv

AOA_TESTS := aoa_scene aoa_list1024 aoa_regs_queue aoa_mismatch aoa_stale aoa_errors aoa_abort aoa_reset \
  aoa_abort_phases aoa_fit_axes aoa_abort_late aoa_reset_apb aoa_abort_drain aoa_abort_edge \
  aoa_end_requests aoa_reset_busy aoa_abort_errors
TESTS += $(AOA_TESTS)
$(foreach t,$(AOA_TESTS),$(eval $(t)_TOP := tb_aoa)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 600))

# Grid, calibration and exponent spread, cells to the NumPy beamscan
aoa_scene_SEED := 21
aoa_scene_POST := $(PYTHON) dv/scripts/check_aoa.py $(BUILD)/results/aoa_scene_cells.txt

# Throughput with random latency and backpressure
aoa_list1024_SEED := 23
aoa_list1024_ARGS += +axi_mem_lat_min=20 +axi_mem_lat_max=180 +axi_mem_ar_ready=70 +axi_mem_r_valid=80 \
  +axi_mem_aw_ready=70 +axi_mem_w_ready=70 +axi_mem_b_valid=80

# Slow memory for the queue, fast memory for the error cases
aoa_regs_queue_ARGS += +axi_mem_lat_min=50 +axi_mem_lat_max=250
aoa_errors_ARGS += +axi_mem_lat_min=1 +axi_mem_lat_max=4 +axi_mem_aw_ready=100 +axi_mem_ar_ready=100
aoa_abort_SEED := 25
aoa_reset_SEED := 27
aoa_abort_late_SEED := 29
